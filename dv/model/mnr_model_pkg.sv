// Menorca-UWB reference model

package mnr_model_pkg;

  import mnr_pkg::*;

  `include "mnr_model_types.svh"
  `include "mnr_model_math.svh"
  `include "mnr_model_air.svh"
  `include "mnr_model_crc.svh"
  `include "mnr_model_encoder.svh"
  `include "mnr_model_aes.svh"
  `include "mnr_model_keystream.svh"
  `include "mnr_model_frame.svh"
  `include "mnr_model_tx.svh"
  `include "mnr_model_conditioner.svh"
  `include "mnr_model_notch.svh"
  `include "mnr_model_derotator.svh"
  `include "mnr_model_labeller.svh"
  `include "mnr_model_correlator.svh"
  `include "mnr_model_engine.svh"
  `include "mnr_model_detector.svh"
  `include "mnr_model_track.svh"
  `include "mnr_model_delimiter.svh"
  `include "mnr_model_first_path.svh"
  `include "mnr_model_header.svh"
  `include "mnr_model_sts.svh"
  `include "mnr_model_rx_result.svh"
  `include "mnr_model_rx.svh"
  `include "mnr_model_loopback.svh"
  `include "mnr_model_adc_file.svh"
  `include "mnr_model_regs.svh"

endpackage
