rtl/tak_mon.v
dv/check/tak_mon_chk.sv
dv/unit/tak_mon/tb_tak_mon.sv
+incdir+dv/unit
