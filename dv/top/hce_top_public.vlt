`verilator_config
// Top-level tests: only the ports of hce_top are read and driven through VPI. Making them alone
// public (instead of --public-flat-rw on every signal) keeps Verilator's optimizations on the
// rest of the design.
public_flat_rw -module "hce_top" -var "*"
