rtl/tak_load.v
dv/unit/tak_load/tb_tak_load.sv
