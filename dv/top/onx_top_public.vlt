`verilator_config

// ports and nets of the top level
public_flat_rw -module "onx_top" -var "*"

// gate enables that the idle-gap and residency tests watch
public_flat_rd -module "onx_clk_gate" -var "en_i"
public_flat_rd -module "onx_port" -var "link_gate"
