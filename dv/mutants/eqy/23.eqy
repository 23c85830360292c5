# Equivalence of mutant 23 (rtl/csr/hce_csr_regs.sv: the default of key_load_o '0 -> '1) with
# the original: every field of key_load_o is assigned after the default, so no bit of the
# default reaches an output. gold/ is the original tree's rtl/, gate/ the mutant's.
[gold]
read_slang gold/pkg/hce_pkg.sv gold/csr/hce_csr_regs.sv --top hce_csr_regs
prep -top hce_csr_regs

[gate]
read_slang gate/pkg/hce_pkg.sv gate/csr/hce_csr_regs.sv --top hce_csr_regs
prep -top hce_csr_regs

[strategy sat]
use sat
depth 2
