+incdir+rtl/include
+incdir+rtl/sched
rtl/sched/dn_sched_class.v
dv/tb/dn_tb_pkg.sv
dv/checkers/dn_sched_class_chk.sv
dv/unit/sched_class/tb.sv
