`verilator_config

// scratchpad write ports, read by the skip latency tests
public_flat_rd -module "qn_spad" -var "wr_req"
public_flat_rd -module "qn_spad" -var "wr_gnt"
public_flat_rd -module "qn_spad" -var "wr_addr"

// reset synchronizers, set released by the harness at time 0
public_flat_rw -module "qn_rst_sync" -var "sync"
