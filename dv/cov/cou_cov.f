+incdir+dv/cov
dv/cov/cou_cov_pc.sv
dv/cov/cou_cov_hbmc.sv
dv/cov/cou_cov_port.sv
dv/cov/cou_cov_fifo.sv
dv/cov/cou_cov_col_queues.sv
dv/cov/cou_cov_row_queue.sv
dv/cov/cou_cov_credit.sv
dv/cov/cou_cov_excl.sv
dv/cov/cou_cov_token.sv
dv/cov/cou_cov_bind.sv
