rtl/pkg/mnr_pkg.sv
rtl/lib/mnr_reset_sync.sv
rtl/lib/mnr_ram_1r1w.sv
rtl/lib/mnr_aes128_pkg.sv
rtl/lib/mnr_aes128.sv
rtl/lib/mnr_cordic_stage.sv
rtl/lib/mnr_cordic.sv
rtl/tx/mnr_tx_pkg.sv
rtl/tx/mnr_crc16.sv
rtl/tx/mnr_tx_conv_enc.sv
rtl/tx/mnr_tx_launch.sv
rtl/tx/mnr_tx_builder.sv
rtl/tx/mnr_tx_shaper.sv
rtl/tx/mnr_tx.sv
rtl/host/mnr_irq.sv
rtl/host/mnr_counters.sv
rtl/host/mnr_key.sv
rtl/host/mnr_regs_axil.sv
rtl/host/mnr_regs_map.sv
rtl/host/mnr_regs_cfg.sv
rtl/host/mnr_regs.sv
rtl/host/mnr_dma_fifo.sv
rtl/host/mnr_dma_tags.sv
rtl/host/mnr_dma_watchdog.sv
rtl/host/mnr_dma_pack.sv
rtl/host/mnr_dma_read.sv
rtl/host/mnr_dma_write_client.sv
rtl/host/mnr_dma_write.sv
rtl/host/mnr_dma.sv
rtl/seq/mnr_timebase.sv
rtl/seq/mnr_rf_ctrl.sv
rtl/seq/mnr_seq_spans.sv
rtl/seq/mnr_seq_record.sv
rtl/seq/mnr_seq_round.sv
rtl/seq/mnr_seq_timing.sv
rtl/seq/mnr_seq_requests.sv
rtl/seq/mnr_sequencer.sv
rtl/rx/mnr_sts_keystream.sv
rtl/seq/mnr_sts_owner.sv
rtl/rx/mnr_rx_derot_table_pkg.sv
rtl/rx/mnr_rx_notch_table_pkg.sv
rtl/rx/mnr_rx_notch_pkg.sv
rtl/rx/mnr_rx_notch_adapt.sv
rtl/rx/mnr_rx_notch.sv
rtl/rx/mnr_rx_notch_fft_stage.sv
rtl/rx/mnr_rx_notch_fft.sv
rtl/rx/mnr_rx_notch_search.sv
rtl/rx/mnr_rx_notch_pair.sv
rtl/rx/mnr_rx_cond.sv
rtl/rx/mnr_rx_derot.sv
rtl/rx/mnr_rx_label.sv
rtl/rx/mnr_rx_front.sv
rtl/rx/mnr_rx_corr_pkg.sv
rtl/rx/mnr_rx_corr_lane.sv
rtl/rx/mnr_rx_corr_label.sv
rtl/rx/mnr_rx_corr.sv
rtl/rx/mnr_rx_engine_pkg.sv
rtl/rx/mnr_rx_engine_update.sv
rtl/rx/mnr_rx_engine_read.sv
rtl/rx/mnr_rx_engine.sv
rtl/rx/mnr_rx_acq_recip.sv
rtl/rx/mnr_rx_acq_pkg.sv
rtl/rx/mnr_rx_acq_peak.sv
rtl/rx/mnr_rx_acq.sv
rtl/rx/mnr_rx_delim.sv
rtl/rx/mnr_rx_track_divide.sv
rtl/rx/mnr_rx_track_phase.sv
rtl/rx/mnr_rx_track_detect.sv
rtl/rx/mnr_rx_track_filter.sv
rtl/rx/mnr_rx_track.sv
rtl/rx/mnr_rx_agc.sv
rtl/rx/mnr_rx_ctrl.sv
rtl/rx/mnr_rx_header_pkg.sv
rtl/rx/mnr_rx_header_rake.sv
rtl/rx/mnr_rx_header_track.sv
rtl/rx/mnr_rx_header.sv
rtl/rx/mnr_rx_viterbi_pkg.sv
rtl/rx/mnr_rx_viterbi_acs.sv
rtl/rx/mnr_rx_viterbi_trace.sv
rtl/rx/mnr_rx_viterbi.sv
rtl/rx/mnr_rx_payload.sv
rtl/rx/mnr_rx_fp_power.sv
rtl/rx/mnr_rx_fp_weight.sv
rtl/rx/mnr_rx_fp_fit_table_pkg.sv
rtl/rx/mnr_rx_fp_fit_decide.sv
rtl/rx/mnr_rx_fp_fit_square.sv
rtl/rx/mnr_rx_fp_fit_walk.sv
rtl/rx/mnr_rx_fp_fit.sv
rtl/rx/mnr_rx_fp_angle.sv
rtl/rx/mnr_rx_fp_stamp.sv
rtl/rx/mnr_rx_fp_window.sv
rtl/rx/mnr_rx_fp_level.sv
rtl/rx/mnr_rx_fp.sv
rtl/rx/mnr_rx_sts_pkg.sv
rtl/rx/mnr_rx_sts_place.sv
rtl/rx/mnr_rx_sts.sv
rtl/rx/mnr_rx_sts_multiply.sv
rtl/rx/mnr_rx_sts_scale.sv
rtl/rx/mnr_rx_sts_edge.sv
rtl/rx/mnr_rx_sts_check.sv
rtl/rx/mnr_rx_dump.sv
rtl/rx/mnr_rx_result.sv
rtl/rx/mnr_rx.sv
rtl/top/mnr_top.sv
