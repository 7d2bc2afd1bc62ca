dv/checkers/dn_bitmap_find_chk.sv
dv/checkers/dn_build_chk.sv
dv/checkers/dn_cell_alloc_chk.sv
dv/checkers/dn_cqe_chk.sv
dv/checkers/dn_csr_chk.sv
dv/checkers/dn_db_chk.sv
dv/checkers/dn_dma_chk.sv
dv/checkers/dn_fifo_chk.sv
dv/checkers/dn_icrc_chk.sv
dv/checkers/dn_key_chk.sv
dv/checkers/dn_key_hold_chk.sv
dv/checkers/dn_park_chk.sv
dv/checkers/dn_pbuf_chk.sv
dv/checkers/dn_qpc_chk.sv
dv/checkers/dn_qpc_held_chk.sv
dv/checkers/dn_ram_1r1w_chk.sv
dv/checkers/dn_ram_sp_chk.sv
dv/checkers/dn_rel_chk.sv
dv/checkers/dn_rel_jobs_chk.sv
dv/checkers/dn_rel_place_chk.sv
dv/checkers/dn_rel_touch_chk.sv
dv/checkers/dn_resp_chk.sv
dv/checkers/dn_resp_state_chk.sv
dv/checkers/dn_rnic_chk.sv
dv/checkers/dn_rr_arb_chk.sv
dv/checkers/dn_rxp_chk.sv
dv/checkers/dn_sched_chk.sv
dv/checkers/dn_sched_class_chk.sv
dv/checkers/dn_sched_rate_chk.sv
dv/checkers/dn_skid_chk.sv
dv/checkers/dn_wqe_chk.sv
