+incdir+rtl/include
rtl/cmd/qn_cmd_queue.v
rtl/cmd/qn_cmd_fetch.v
rtl/cmd/qn_cmd_shape.v
rtl/cmd/qn_cmd_decode.v
rtl/cmd/qn_cmd_sb.v
rtl/cmd/qn_cmd_dispatch.v
rtl/cmd/qn_cmd.v
