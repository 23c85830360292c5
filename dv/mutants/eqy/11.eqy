# Equivalence of mutant 11 (rtl/common/hce_scrub_ctl.sv: the reset value of fl_stale_q '0 ->
# '1) with the original, at the parameters of every instance (RSP_LAT 2; DEPTH and DATA_W do
# not reach the stale flags): a stale flag is read only together with the valid flag of the
# same read in flight (res_fix), the valid flags reset to 0, and both shift out within
# RSP_LAT cycles, so no output differs. The flags and live-content bits of the reads in flight
# (the live bits are datapath registers without reset, read only with their valid flag) are
# left unmatched so
# that they stay inside the partition of the result, and that partition is proved by
# k-induction (sby); gold/ is the original tree's rtl/, gate/ the mutant's.
[gold]
read_slang gold/pkg/hce_pkg.sv gold/common/hce_scrub_ctl.sv --top hce_scrub_ctl
prep -top hce_scrub_ctl

[gate]
read_slang gate/pkg/hce_pkg.sv gate/common/hce_scrub_ctl.sv --top hce_scrub_ctl
prep -top hce_scrub_ctl

[match hce_scrub_ctl]
gold-nomatch fl_stale_*
gate-nomatch fl_stale_*
gold-nomatch fl_vld_*
gate-nomatch fl_vld_*
gold-nomatch res_stale
gate-nomatch res_stale
gold-nomatch fl_live_*
gate-nomatch fl_live_*

[strategy sby]
use sby
depth 6
engine smtbmc yices
