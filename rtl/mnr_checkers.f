rtl/checkers/mnr_aes128_chk.sv
rtl/checkers/mnr_cordic_chk.sv
rtl/checkers/mnr_dma_chk.sv
rtl/checkers/mnr_dma_fifo_chk.sv
rtl/checkers/mnr_dma_read_chk.sv
rtl/checkers/mnr_dma_tags_chk.sv
rtl/checkers/mnr_dma_write_chk.sv
rtl/checkers/mnr_dma_write_client_chk.sv
rtl/checkers/mnr_regs_chk.sv
rtl/checkers/mnr_rf_ctrl_watch.sv
rtl/checkers/mnr_rf_ctrl_chk.sv
rtl/checkers/mnr_rx_acq_chk.sv
rtl/checkers/mnr_rx_agc_chk.sv
rtl/checkers/mnr_rx_notch_chk.sv
rtl/checkers/mnr_rx_notch_adapt_chk.sv
rtl/checkers/mnr_rx_notch_fft_stage_chk.sv
rtl/checkers/mnr_rx_notch_search_chk.sv
rtl/checkers/mnr_rx_notch_pair_chk.sv
rtl/checkers/mnr_rx_cond_chk.sv
rtl/checkers/mnr_rx_corr_chk.sv
rtl/checkers/mnr_rx_corr_label_chk.sv
rtl/checkers/mnr_rx_ctrl_chk.sv
rtl/checkers/mnr_rx_result_chk.sv
rtl/checkers/mnr_rx_delim_chk.sv
rtl/checkers/mnr_rx_derot_chk.sv
rtl/checkers/mnr_rx_dump_chk.sv
rtl/checkers/mnr_rx_engine_chk.sv
rtl/checkers/mnr_rx_engine_read_chk.sv
rtl/checkers/mnr_rx_fp_chk.sv
rtl/checkers/mnr_rx_fp_weight_chk.sv
rtl/checkers/mnr_rx_fp_fit_chk.sv
rtl/checkers/mnr_rx_front_chk.sv
rtl/checkers/mnr_rx_header_chk.sv
rtl/checkers/mnr_rx_label_chk.sv
rtl/checkers/mnr_rx_payload_chk.sv
rtl/checkers/mnr_rx_sts_place_chk.sv
rtl/checkers/mnr_rx_sts_chk.sv
rtl/checkers/mnr_rx_sts_check_chk.sv
rtl/checkers/mnr_rx_viterbi_acs_chk.sv
rtl/checkers/mnr_rx_viterbi_chk.sv
rtl/checkers/mnr_rx_viterbi_trace_chk.sv
rtl/checkers/mnr_sequencer_chk.sv
rtl/checkers/mnr_sts_keystream_chk.sv
rtl/checkers/mnr_sts_owner_chk.sv
rtl/checkers/mnr_timebase_chk.sv
rtl/checkers/mnr_tx_builder_chk.sv
rtl/checkers/mnr_tx_chk.sv
rtl/checkers/mnr_tx_shaper_chk.sv
rtl/checkers/mnr_rx_track_chk.sv
