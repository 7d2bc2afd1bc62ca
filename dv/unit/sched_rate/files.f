+incdir+rtl/include
rtl/common/dn_ram_sp_tile.v
rtl/common/dn_ram_rf_tile.v
rtl/common/dn_ram_1r1w.v
rtl/common/dn_fifo.v
rtl/rel/dn_rel_wheel.v
rtl/sched/dn_sched_rate.v
dv/checkers/dn_fifo_chk.sv
dv/checkers/dn_ram_1r1w_chk.sv
dv/checkers/dn_sched_rate_chk.sv
dv/unit/sched_rate/tb.sv
