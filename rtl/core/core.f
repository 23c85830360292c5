hce_core_pkg.sv
hce_core_rom.sv
hce_core_bbuf.sv
hce_core_bank.sv
hce_core_hreg.sv
hce_core_mid.sv
hce_core_ctrl.sv
hce_sha2_round.sv
hce_sha2_sched.sv
hce_keccak_round.sv
hce_core_sinj.sv
hce_keccak_chi_masked.sv
hce_keccak_round_masked.sv
hce_prng.sv
hce_core_mctl.sv
hce_core.sv
hce_squeeze.sv
