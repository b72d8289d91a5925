qn_vseq.sby