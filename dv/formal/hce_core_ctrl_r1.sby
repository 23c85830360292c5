[options]
mode prove

[engines]
abc pdr

[script]
read_slang -G ROUNDS=1 hce_pkg.sv hce_core_pkg.sv hce_core_ctrl.sv hce_core_ctrl_formal.sv --top hce_core_ctrl_formal
prep -top hce_core_ctrl_formal

[files]
../../rtl/pkg/hce_pkg.sv
../../rtl/core/hce_core_pkg.sv
../../rtl/core/hce_core_ctrl.sv
hce_core_ctrl_formal.sv
