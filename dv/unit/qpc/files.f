+incdir+rtl/include
dv/tb/dn_tb_pkg.sv
rtl/common/dn_ram_1r1w.v
rtl/common/dn_ram_rf_tile.v
rtl/qpc/dn_qpc_probe.v
rtl/qpc/dn_qpc_decide.v
rtl/qpc/dn_qpc_wait.v
rtl/qpc/dn_qpc_pins.v
rtl/qpc/dn_qpc_conn.v
rtl/qpc/dn_qpc_rsp.v
rtl/qpc/dn_qpc_valid.v
rtl/qpc/dn_qpc_wb.v
rtl/qpc/dn_qpc_cmd.v
rtl/qpc/dn_qpc_select.v
rtl/qpc/dn_qpc_ways.v
rtl/qpc/dn_qpc_miss.v
rtl/qpc/dn_qpc_gather.v
rtl/qpc/dn_qpc_answer.v
rtl/qpc/dn_qpc_lookup.v
rtl/qpc/dn_qpc.v
dv/checkers/dn_qpc_chk.sv
dv/checkers/dn_qpc_held_chk.sv
dv/unit/qpc/tb.sv
