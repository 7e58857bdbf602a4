dv/sva/cou_sva_row_gen.sv
dv/sva/cou_sva_bind.sv
