+incdir+include
back/slv_output.v
back/slv_output_lane.v
back/slv_output_port.v
common/slv_ram_1r1w.v
common/slv_ram_sp.v
common/slv_sync_reset.v
common/slv_tile_beats.v
front/slv_chan_nrec_seed.v
front/slv_chan_store.v
front/slv_dispatch.v
front/slv_host.v
front/slv_host_evlog.v
front/slv_host_tables.v
front/slv_ingest.v
front/slv_irc.v
front/slv_irc_chol.v
front/slv_irc_rsqrt.v
front/slv_irc_sched.v
front/slv_irc_seed.v
front/slv_irc_store.v
front/slv_irc_wcol.v
front/slv_irc_whiten.v
front/slv_nrec.v
front/slv_timing.v
lane/slv_kbest.v
lane/slv_kbest_alt.v
lane/slv_kbest_compl.v
lane/slv_kbest_const.v
lane/slv_kbest_level.v
lane/slv_kbest_pe2.v
lane/slv_kbest_rank.v
lane/slv_kbest_residual.v
lane/slv_kbest_root.v
lane/slv_lane_ctx.v
lane/slv_lane.v
lane/slv_lane_quality.v
lane/slv_ped_sort.v
lane/slv_qr.v
lane/slv_qr_carry.v
lane/slv_qr_col.v
lane/slv_qr_cols.v
lane/slv_qr_conv.v
lane/slv_qr_conv_row.v
lane/slv_qr_front.v
lane/slv_qr_front_dot.v
lane/slv_qr_front_pick.v
lane/slv_qr_front_scale.v
lane/slv_qr_gain.v
lane/slv_qr_lead.v
lane/slv_qr_out.v
lane/slv_qr_sign.v
lane/slv_qr_terms.v
lane/slv_qr_tree.v
lane/slv_soft.v
lane/slv_soft_gain.v
lane/slv_soft_llr.v
stats/slv_stats.v
stats/slv_stats_acc.v
stats/slv_stats_div.v
stats/slv_stats_form.v
stats/slv_stats_page.v
slv_top.v
