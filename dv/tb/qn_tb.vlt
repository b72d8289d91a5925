`verilator_config

// scratchpad write ports, read by the skip latency tests
public_flat_rd -module "qn_spad" -var "wr_req"
public_flat_rd -module "qn_spad" -var "wr_gnt"
public_flat_rd -module "qn_spad" -var "wr_addr"
