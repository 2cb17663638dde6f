rtl/bfs_pkg.sv
rtl/bfs_sync_cell.sv
rtl/bfs_reset_sync.sv
rtl/bfs_cdc_handshake.sv
rtl/bfs_tap.sv
rtl/bfs_gf_mul.sv
rtl/bfs_aes_sbox.sv
rtl/bfs_aes.sv
rtl/bfs_aes_arbiter.sv
rtl/bfs_cmac.sv
rtl/bfs_otp_ctrl.sv
rtl/bfs_rs_syndrome.sv
rtl/bfs_gf_inv.sv
rtl/bfs_rs_solver.sv
rtl/bfs_rs_chien.sv
rtl/bfs_rs_forney.sv
rtl/bfs_repair_slots.sv
rtl/bfs_rs_decoder.sv
rtl/bfs_keystore.sv
rtl/bfs_entropy_draw.sv
rtl/bfs_auth.sv
rtl/bfs_budget_check.sv
rtl/bfs_cfg_regs.sv
rtl/bfs_mode_ctrl.sv
rtl/bfs_transition_seq.sv
rtl/bfs_wsp_ctrl.sv
rtl/bfs_capture_seq.sv
rtl/bfs_phase_shifter.sv
rtl/bfs_decompressor.sv
rtl/bfs_butterfly.sv
rtl/bfs_scrambler.sv
rtl/bfs_keystream.sv
rtl/bfs_compactor.sv
rtl/bfs_misr.sv
rtl/bfs_prpg.sv
rtl/bfs_lbist.sv
rtl/bfs_mbist_march.sv
rtl/bfs_mbist_log.sv
rtl/bfs_mbist.sv
rtl/bfs_rs_encoder.sv
rtl/bfs_repair_ctrl.sv
rtl/bfs_puf_voter.sv
rtl/bfs_puf_reader.sv
rtl/bfs_puf_ctrl.sv
rtl/bfs_scan_port.sv
rtl/bfs_apb_regs.sv
rtl/bfs_scheduler.sv
rtl/bfs_top.sv
