dv/checkers/dsc_fifo_checker.sv
dv/checkers/dsc_fifo_bind.sv
dv/checkers/dsc_reg_slice_checker.sv
dv/checkers/dsc_reg_slice_bind.sv
dv/checkers/dsc_divider_checker.sv
dv/checkers/dsc_divider_bind.sv
dv/checkers/dsc_ram_1p_checker.sv
dv/checkers/dsc_ram_1p_bind.sv
dv/checkers/dsc_ram_1r1w_checker.sv
dv/checkers/dsc_ram_1r1w_bind.sv
