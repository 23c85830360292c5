[options]
mode prove
depth 16

[engines]
smtbmc yices

[script]
read_slang hce_pkg.sv hce_scrub_ctl.sv hce_scrub_ctl_formal.sv --top hce_scrub_ctl_formal
prep -top hce_scrub_ctl_formal

[files]
../../rtl/pkg/hce_pkg.sv
../../rtl/common/hce_scrub_ctl.sv
hce_scrub_ctl_formal.sv
