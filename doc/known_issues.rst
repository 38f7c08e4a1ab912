Known issues
============

This list holds every feature of the requirements that is not built yet,
every target that is not met or not measured, every test that fails and every
weakness that is known. Each has a line and a reason. A release has all its
features and no known data corruption or hang, so this one is not a release.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - State
   * - Adaptive complex notches in the receive path
     - The notch is built and tested as a unit (notch_cw), but the
       conditioning unit still has a pass-through stage in its place. One
       notch synthesizes to about 165,000 cells, so four of them would be
       larger than the rest of the design, and its area must come down before
       it is wired in.
   * - Carrier and clock tracking loops
     - Not built. The rates stay at the values loaded by acquisition, so the
       receiver relies on the acquisition estimate alone. The timestamp's
       fractional-timing correction is not applied.
   * - Sequence unit
     - The AES-128 core and the keystream generator are built and tested as
       units, but the sequence estimate, its first path and the consistency
       check are not built, and the transmitter sends no sequence. A non-zero
       STS_PULSES is refused with CONFIG_ERROR, and the dump writes zeros for
       the sequence estimates.
   * - Least-squares first-path fit
     - Not built. The fraction comes from a parabola through three taps, which
       merges close multipath as the design review found.
   * - Two-way ranging rounds and the round descriptor
     - Not built. The sequencer runs single operations only.
   * - Coverage, formal proofs
     - Not run. They join CI once every unit runs at the top level.
   * - Layout of the whole design
     - Not run. Only mnr_tx and mnr_sequencer were laid out. The design has
       about 500,000 cells and the correlator alone about 120,000, so make pnr
       needs reduced sizes or a unit-by-unit run, which is not defined yet.
       The gate-level test and the start-from-X check in Icarus were not run.

Targets not met or not measured
-------------------------------

Measured by `make figures` with the AGC off, a fixed ADC gain and no tracking
loops (doc/figures.rst):

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Best measured
   * - Timestamp RMS error at -15 dB, +/-40 ppm
     - 3 cm
     - 10.0 cm on the 301 frames with a good header. The error grows with the
       offset and stays at 10.7 cm without noise, which points at the missing
       fractional-timing correction and clock loop.
   * - Frames received at -15 dB
     - Every acquired frame received
     - 301 of 500 have a good header. In 21 the delimiter was confirmed 3 to 20
       symbols off.
   * - Timestamp in the registers within 20 us of the last sequence sample
     - 6,656 clocks
     - 125 to 129 clocks after the last frame sample, but about 12,900 clocks
       after the guard, because the result is published after the header and
       payload. A frame with a sequence would miss the target until the
       timestamp is published before the header.
   * - Multipath accuracy (90% within 10 cm)
     - 90%
     - Not measured. The least-squares fit is not built.
   * - Continuous-wave interferer 25 dB above the signal, early-copy tamper
       detection
     - At most 3 dB loss, 99% flagged, at most 1% false flags
     - Not measured. The notches are not in the path and the sequence unit is
       not built.
   * - False acquisitions on noise
     - At most 1 in 10,000 windows
     - 0 in 10,000, which does not show the rate at 95% confidence (that needs
       about 30,000 windows).

Failing tests
-------------

No test fails. Every line of dv/tests/top_tests.txt and every unit test
passes in `make test`. The offset dump comparisons (rx_dump at +40 and -40 ppm)
compare only one dump per line, because the other rounds end with
HEADER_ERROR in the design and in the model alike, since nothing tracks the
offset.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Weakness
     - Seen in
   * - After a delimiter timeout inside an open window the receiver can
       acquire on the delimiter itself. The angle at the peak is then half a
       turn off, the carrier rate is wrong, and a false delimiter can be
       confirmed in the header (HEADER_ERROR, timestamp far off).
     - Unit test top_smoke with +delim_limit=20, and the reference model
   * - When the delimiter weights round to zero or one (DELIM_SHIFT too large
       for the code length and frame count), a few positive decisions can pass
       the window-normalized threshold and confirm a false delimiter early (2
       of 68 scenarios in delim_detect).
     - Unit test delim_detect
   * - With the reset ACQ_SHIFT of 4, a strong L = 127 peak and its neighbour
       both saturate, and the earliest-tap rule places the peak on
       P_REF + 1. The timestamp stays exact.
     - Unit test top_smoke
   * - The eight delimiter frames add noise but no signal to H, a loss of
       N/(N + 8): 1 dB at N = 30 and 4 dB for a 16-symbol preamble.
     - The design review
   * - Two events for the same counter in one clock count once.
     - Reading of mnr_sequencer
   * - A timeout of the RF request that turns the radio off after one
       operation can end the next operation.
     - Reading of mnr_sequencer
   * - A write data channel that stalls for good also holds back the other
       write client of the DMA, bounded by that client's own timeout.
     - Reading of mnr_dma
   * - A header start that comes after the first header sample but before the
       next frame is not detected, and the first header bit then misses
       samples.
     - Reading of mnr_rx_header
   * - The correlator's label delay is rated for 8 irregular events (skip,
       repeat, jump, enable) per correlator latency. Beyond that the affected
       clocks are dropped as repeats.
     - Unit test corr_random
   * - The notch's reference model in notch_cw was written together with the
       notch RTL, so it is not independent of the design. A floating-point
       replay is the only independent check.
     - Structure of the notch_cw test
   * - The AGC and the AGC_RESTART counter count runs of consecutive restarts,
       so two forced steps in adjacent frames count once.
     - Unit test top_smoke
   * - The mutant shares give 16 control rows and 14 data rows, one control
       row more than half.
     - The mutant table
   * - The AGC and the receive controller assume a front-end latency of 9
       clocks, which changes when the notches are added.
     - Reading of mnr_rx_agc and mnr_rx_ctrl
