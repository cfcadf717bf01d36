+incdir+rtl
rtl/nyk_ram_1r1w.v
rtl/nyk_crc16.v
rtl/nyk_scrambler.v
rtl/nyk_code_table.v
rtl/nyk_enc_input.v
rtl/nyk_enc_parity.v
rtl/nyk_enc_fill_table.v
rtl/nyk_enc_rotator.v
rtl/nyk_enc_line.v
rtl/nyk_enc.v
rtl/nyk_sync_hunter.v
rtl/nyk_sync_lane.v
rtl/nyk_sync_request.v
rtl/nyk_sync_start.v
rtl/nyk_sync_tracker.v
rtl/nyk_sync.v
rtl/nyk_buf_frame.v
rtl/nyk_buf_read.v
rtl/nyk_buf.v
rtl/nyk_dec_shifter.v
rtl/nyk_dec_cnu.v
rtl/nyk_dec_rotation.v
rtl/nyk_dec_issue.v
rtl/nyk_dec_lane.v
rtl/nyk_dec_frame.v
rtl/nyk_dec_datapath.v
rtl/nyk_dec_check.v
rtl/nyk_dec.v
rtl/nyk_est_hist.v
rtl/nyk_est_log.v
rtl/nyk_est_table.v
rtl/nyk_est_multiply.v
rtl/nyk_est_blend.v
rtl/nyk_est_frame.v
rtl/nyk_est.v
rtl/nyk_out.v
rtl/nyk_csr_counter.v
rtl/nyk_csr.v
rtl/nyk_fec.v
