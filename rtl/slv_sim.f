-F slv_top.f
-F slv_macros.f
checkers/slv_chk_arm.sv
checkers/slv_chan_store_chk.sv
checkers/slv_cover_chk.sv
checkers/slv_dispatch_chk.sv
checkers/slv_flow_chk.sv
checkers/slv_host_chk.sv
checkers/slv_ingest_chk.sv
checkers/slv_irc_chk.sv
checkers/slv_irc_chol_chk.sv
checkers/slv_irc_rsqrt_chk.sv
checkers/slv_irc_store_chk.sv
checkers/slv_irc_wcol_chk.sv
checkers/slv_irc_whiten_chk.sv
checkers/slv_kbest_chk.sv
checkers/slv_lane_chk.sv
checkers/slv_lane_quality_chk.sv
checkers/slv_output_chk.sv
checkers/slv_ped_sort_chk.sv
checkers/slv_qr_chk.sv
checkers/slv_qr_cols_chk.sv
checkers/slv_qr_front_chk.sv
checkers/slv_soft_chk.sv
checkers/slv_stats_chk.sv
checkers/slv_timing_chk.sv
