dv/checkers/skd_fifo_checker.sv
dv/checkers/skd_ram_1rw_checker.sv
dv/checkers/skd_ram_1r1w_checker.sv
dv/checkers/skd_common_bind.sv
