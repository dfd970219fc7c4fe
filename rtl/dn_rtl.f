rtl/dn_pkg.sv
rtl/dn_inv_pkg.sv
rtl/dn_cfg_if.sv
rtl/dn_commit_if.sv
rtl/dn_stat_if.sv
rtl/dn_deadline_if.sv
rtl/dn_close_if.sv
rtl/dn_aring_if.sv
rtl/dn_iring_if.sv
rtl/dn_eqo_if.sv
rtl/dn_gstore_if.sv
rtl/dn_hstore_if.sv
rtl/dn_cov_if.sv
rtl/dn_qring_if.sv
rtl/dn_wbank_wr_if.sv
rtl/dn_bank_if.sv
rtl/dn_re_if.sv
rtl/dn_abort_if.sv
rtl/dn_ram_1p.sv
rtl/dn_ram_1r1w.sv
rtl/dn_recip_seed.sv
rtl/dn_recip.sv
rtl/dn_recip_serial.sv
rtl/dn_cinv_pkg.sv
rtl/dn_rsqrt_seed.sv
rtl/dn_rsqrt.sv
rtl/dn_cinv_xcol.sv
rtl/dn_cinv_xbuf.sv
rtl/dn_cinv_issue.sv
rtl/dn_cinv_mac.sv
rtl/dn_cinv_post.sv
rtl/dn_cinv_core.sv
rtl/dn_cfg_axil.sv
rtl/dn_cfg.sv
rtl/dn_slot.sv
rtl/dn_seq_est.sv
rtl/dn_seq.sv
rtl/dn_cinv.sv
rtl/dn_hin_gstore.sv
rtl/dn_hin_cov.sv
rtl/dn_hin.sv
rtl/dn_wht_ring.sv
rtl/dn_wht_mac.sv
rtl/dn_wht_out.sv
rtl/dn_wht.sv
rtl/dn_gram_norm.sv
rtl/dn_gram.sv
rtl/dn_inv_bnorm.sv
rtl/dn_inv_snorm.sv
rtl/dn_inv2_serial.sv
rtl/dn_mul2_serial.sv
rtl/dn_add2_serial.sv
rtl/dn_inv2.sv
rtl/dn_mul2.sv
rtl/dn_add2.sv
rtl/dn_inv_seq.sv
rtl/dn_inv_dline.sv
rtl/dn_inv_xbar.sv
rtl/dn_inv_aring.sv
rtl/dn_inv_fbank.sv
rtl/dn_inv_oring.sv
rtl/dn_inv.sv
rtl/dn_filt_hstore.sv
rtl/dn_filt_load.sv
rtl/dn_filt_row.sv
rtl/dn_filt_mac.sv
rtl/dn_filt_pass1.sv
rtl/dn_filt_comp.sv
rtl/dn_filt_gain.sv
rtl/dn_filt_round.sv
rtl/dn_filt_pass2.sv
rtl/dn_filt_pass3.sv
rtl/dn_filt.sv
rtl/dn_wbank.sv
rtl/dn_rx.sv
rtl/dn_skid.sv
rtl/dn_eq_tree.sv
rtl/dn_eq_mac.sv
rtl/dn_eq_round.sv
rtl/dn_eq.sv
rtl/dn_out.sv
rtl/dn_top.sv
