qn_cmd_fetch.sby