// Menorca-UWB top-level tests

package mnr_top_tests_pkg;
  import mnr_pkg::*;
  import mnr_tb_pkg::*;

  `include "mnr_test_registers.svh"
  `include "mnr_test_reset.svh"
  `include "mnr_test_tx.svh"
  `include "mnr_test_sequencer.svh"
  `include "mnr_test_rx.svh"
  `include "mnr_test_accuracy.svh"
  `include "mnr_test_sts.svh"
  `include "mnr_test_first_path.svh"
  `include "mnr_test_round.svh"
  `include "mnr_test_counters.svh"
  `include "mnr_test_agc.svh"
  `include "mnr_test_notch.svh"
  `include "mnr_test_lock.svh"
  `include "mnr_test_round_lock.svh"
  `include "mnr_test_bounds.svh"
  `include "mnr_test_random.svh"
  `include "mnr_test_random_rounds.svh"
  `include "mnr_test_abort.svh"

  // Create a test by name
  function automatic mnr_tb_test create_test(string name, mnr_tb_env env);
    mnr_test_reg_reset reg_reset;
    mnr_test_reg_access reg_access;
    mnr_test_reg_side_effects reg_side_effects;
    mnr_test_reset_first_access reset_first_access;
    mnr_test_reset_axil reset_axil;
    mnr_test_reset_tx reset_tx;
    mnr_test_reset_dma reset_dma;
    mnr_test_reset_first_frame reset_first_frame;
    mnr_test_tx_frames tx_frames;
    mnr_test_tx_lanes tx_lanes;
    mnr_test_tx_late tx_late;
    mnr_test_tx_underrun tx_underrun;
    mnr_test_seq_abort seq_abort;
    mnr_test_seq_busy seq_busy;
    mnr_test_dma_stall dma_stall;
    mnr_test_seq_abort_rx seq_abort_rx;
    mnr_test_rx_loopback rx_loopback;
    mnr_test_rx_dump rx_dump;
    mnr_test_rx_file rx_file;
    mnr_test_rx_delim_limit rx_delim_limit;
    mnr_test_rx_header_error rx_header_error;
    mnr_test_rx_timeout rx_timeout;
    mnr_test_rx_deadline rx_deadline;
    mnr_test_acc_file acc_file;
    mnr_test_sts_polarity sts_polarity;
    mnr_test_sts_loopback sts_loopback;
    mnr_test_sts_tamper sts_tamper;
    mnr_test_sts_key_change sts_key_change;
    mnr_test_sts_commit_advance sts_commit_advance;
    mnr_test_sts_gain_step sts_gain_step;
    mnr_test_sts_latency sts_latency;
    mnr_test_fp_wrap fp_wrap;
    mnr_test_rx_refuse rx_refuse;
    mnr_test_round_pair round_pair;
    mnr_test_round_lost round_lost;
    mnr_test_round_reset round_reset;
    mnr_test_round_wrap round_wrap;
    mnr_test_round_reset_both round_reset_both;
    mnr_test_round_delim round_delim;
    mnr_test_counters counters;
    mnr_test_agc_steps agc_steps;
    mnr_test_agc_restart agc_restart;
    mnr_test_agc_rf_stall agc_rf_stall;
    mnr_test_notch_file notch_file;
    mnr_test_rx_slip rx_slip;
    mnr_test_round_lock round_lock;
    mnr_test_seq_bounds seq_bounds;
    mnr_test_seq_wrap seq_wrap;
    mnr_test_seq_counter seq_counter;
    mnr_test_random_frames random_frames;
    mnr_test_random_rounds random_rounds;
    mnr_test_abort_search abort_search;
    mnr_test_abort_pair abort_pair;
    mnr_test_abort_sweep abort_sweep;
    case (name)
      "reg_reset": begin
        reg_reset = new(name, env);
        return reg_reset;
      end
      "reg_access": begin
        reg_access = new(name, env);
        return reg_access;
      end
      "reg_side_effects": begin
        reg_side_effects = new(name, env);
        return reg_side_effects;
      end
      "reset_first_access": begin
        reset_first_access = new(name, env);
        return reset_first_access;
      end
      "reset_axil": begin
        reset_axil = new(name, env);
        return reset_axil;
      end
      "reset_tx": begin
        reset_tx = new(name, env);
        return reset_tx;
      end
      "reset_dma": begin
        reset_dma = new(name, env);
        return reset_dma;
      end
      "reset_first_frame": begin
        reset_first_frame = new(name, env);
        return reset_first_frame;
      end
      "tx_frames": begin
        tx_frames = new(name, env);
        return tx_frames;
      end
      "tx_lanes": begin
        tx_lanes = new(name, env);
        return tx_lanes;
      end
      "tx_late": begin
        tx_late = new(name, env);
        return tx_late;
      end
      "tx_underrun": begin
        tx_underrun = new(name, env);
        return tx_underrun;
      end
      "seq_abort": begin
        seq_abort = new(name, env);
        return seq_abort;
      end
      "seq_busy": begin
        seq_busy = new(name, env);
        return seq_busy;
      end
      "dma_stall": begin
        dma_stall = new(name, env);
        return dma_stall;
      end
      "seq_abort_rx": begin
        seq_abort_rx = new(name, env);
        return seq_abort_rx;
      end
      "rx_loopback": begin
        rx_loopback = new(name, env);
        return rx_loopback;
      end
      "rx_dump": begin
        rx_dump = new(name, env);
        return rx_dump;
      end
      "rx_file": begin
        rx_file = new(name, env);
        return rx_file;
      end
      "rx_delim_limit": begin
        rx_delim_limit = new(name, env);
        return rx_delim_limit;
      end
      "rx_header_error": begin
        rx_header_error = new(name, env);
        return rx_header_error;
      end
      "rx_timeout": begin
        rx_timeout = new(name, env);
        return rx_timeout;
      end
      "rx_deadline": begin
        rx_deadline = new(name, env);
        return rx_deadline;
      end
      "sts_polarity": begin
        sts_polarity = new(name, env);
        return sts_polarity;
      end
      "sts_loopback": begin
        sts_loopback = new(name, env);
        return sts_loopback;
      end
      "sts_tamper": begin
        sts_tamper = new(name, env);
        return sts_tamper;
      end
      "fp_wrap": begin
        fp_wrap = new(name, env);
        return fp_wrap;
      end
      "rx_refuse": begin
        rx_refuse = new(name, env);
        return rx_refuse;
      end
      "sts_key_change": begin
        sts_key_change = new(name, env);
        return sts_key_change;
      end
      "sts_commit_advance": begin
        sts_commit_advance = new(name, env);
        return sts_commit_advance;
      end
      "sts_gain_step": begin
        sts_gain_step = new(name, env);
        return sts_gain_step;
      end
      "sts_latency": begin
        sts_latency = new(name, env);
        return sts_latency;
      end
      "round_pair": begin
        round_pair = new(name, env);
        return round_pair;
      end
      "round_lost": begin
        round_lost = new(name, env);
        return round_lost;
      end
      "round_reset": begin
        round_reset = new(name, env);
        return round_reset;
      end
      "round_wrap": begin
        round_wrap = new(name, env);
        return round_wrap;
      end
      "round_reset_both": begin
        round_reset_both = new(name, env);
        return round_reset_both;
      end
      "round_delim": begin
        round_delim = new(name, env);
        return round_delim;
      end
      "counters": begin
        counters = new(name, env);
        return counters;
      end
      "seq_bounds": begin
        seq_bounds = new(name, env);
        return seq_bounds;
      end
      "seq_wrap": begin
        seq_wrap = new(name, env);
        return seq_wrap;
      end
      "seq_counter": begin
        seq_counter = new(name, env);
        return seq_counter;
      end
      "acc_file": begin
        acc_file = new(name, env);
        return acc_file;
      end
      "agc_steps": begin
        agc_steps = new(name, env);
        return agc_steps;
      end
      "agc_restart": begin
        agc_restart = new(name, env);
        return agc_restart;
      end
      "agc_rf_stall": begin
        agc_rf_stall = new(name, env);
        return agc_rf_stall;
      end
      "notch_file": begin
        notch_file = new(name, env);
        return notch_file;
      end
      "rx_slip": begin
        rx_slip = new(name, env);
        return rx_slip;
      end
      "round_lock": begin
        round_lock = new(name, env);
        return round_lock;
      end
      "random_frames": begin
        random_frames = new(name, env);
        return random_frames;
      end
      "random_rounds": begin
        random_rounds = new(name, env);
        return random_rounds;
      end
      "abort_search": begin
        abort_search = new(name, env);
        return abort_search;
      end
      "abort_pair": begin
        abort_pair = new(name, env);
        return abort_pair;
      end
      "abort_sweep": begin
        abort_sweep = new(name, env);
        return abort_sweep;
      end
      default: return null;
    endcase
  endfunction
endpackage
