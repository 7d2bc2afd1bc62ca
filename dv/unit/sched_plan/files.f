+incdir+rtl/include
+incdir+rtl/sched
rtl/sched/dn_sched_plan.v
dv/tb/dn_tb_pkg.sv
dv/unit/sched_plan/tb.sv
