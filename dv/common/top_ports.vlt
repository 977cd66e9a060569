`verilator_config
// Ports of arr_top that the testbench drives and reads. Only these are public in the
// top-level models, so Verilator keeps every internal net out of the input region.
public_flat_rw -module "arr_top" -var "clk"
public_flat_rw -module "arr_top" -var "rst_n"
public_flat_rw -module "arr_top" -var "s_axil_*"
public_flat_rw -module "arr_top" -var "m_axi_*"
public_flat_rw -module "arr_top" -var "entropy_*"
public_flat_rw -module "arr_top" -var "device_key*"
