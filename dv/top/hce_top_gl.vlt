`verilator_config
// Top-level tests on the gate-level netlist (NETLIST=...): the ports of hce_top alone are public;
// the netlist is flattened, so no engine probe exists there.
public_flat_rw -module "hce_top" -var "aclk"
public_flat_rw -module "hce_top" -var "aresetn"
public_flat_rw -module "hce_top" -var "eclk"
public_flat_rw -module "hce_top" -var "eresetn"
public_flat_rw -module "hce_top" -var "m_axi_*"
public_flat_rw -module "hce_top" -var "s_axil_*"
public_flat_rw -module "hce_top" -var "key_*"
public_flat_rw -module "hce_top" -var "irq_*"
public_flat_rw -module "hce_top" -var "inj_en_i"
public_flat_rw -module "hce_top" -var "ent_*"
public_flat_rw -module "hce_top" -var "s_axis_*"
public_flat_rw -module "hce_top" -var "m_axis_*"
