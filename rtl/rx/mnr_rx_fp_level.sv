// First-path noise floor and levels

module mnr_rx_fp_level #(
    parameter  int POWER_WIDTH  = 32,
    parameter  int SUM_WIDTH    = POWER_WIDTH + 7,
    parameter  int LEVEL_WIDTH  = POWER_WIDTH + 8,
    localparam int FACTOR_WIDTH = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [             2:0] cfg_level_noise_log2,
    input logic [FACTOR_WIDTH-1:0] cfg_level_noise_factor,
    input logic [FACTOR_WIDTH-1:0] cfg_level_peak_fraction,
    input logic [FACTOR_WIDTH-1:0] cfg_level_early_fraction,

    input logic                   fp_level_clear,
    input logic                   fp_level_noise,
    input logic                   fp_level_form,
    input logic                   fp_level_add_p6,
    input logic [POWER_WIDTH-1:0] fp_level_power_p6,
    input logic [POWER_WIDTH-1:0] fp_level_peak,

    output logic                   level_fp_ready,
    output logic [POWER_WIDTH-1:0] level_fp_floor,
    output logic [LEVEL_WIDTH-1:0] level_fp_noise,
    output logic [LEVEL_WIDTH-1:0] level_fp_peak,
    output logic [LEVEL_WIDTH-1:0] level_fp_early
);

  localparam int HALF_WIDTH = POWER_WIDTH / 2;
  localparam int PARTIAL_WIDTH = HALF_WIDTH + FACTOR_WIDTH;

  typedef enum logic [1:0] {
    LEVEL_FLOOR,
    LEVEL_HIGH,
    LEVEL_SUM
  } level_step_t;

  typedef enum logic [2:0] {
    PEAK_LOW,
    PEAK_HIGH,
    EARLY_LOW,
    EARLY_HIGH,
    EARLY_SUM,
    PEAK_DONE
  } peak_step_t;

  logic [SUM_WIDTH-1:0] sum_q;
  logic [POWER_WIDTH-1:0] floor_next;
  level_step_t level_step_q;
  peak_step_t peak_step_q;
  logic [FACTOR_WIDTH-1:0] factor;
  logic [HALF_WIDTH-1:0] half;
  logic [PARTIAL_WIDTH-1:0] partial_q;

  // Sum the noise span
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q <= '0;
    end else if (fp_level_clear) begin
      sum_q <= '0;
    end else if (fp_level_add_p6) begin
      sum_q <= sum_q + SUM_WIDTH'(fp_level_power_p6);
    end
  end

  assign floor_next = POWER_WIDTH'(sum_q >> cfg_level_noise_log2);

  // Step through the products
  // Each level is the factor times the 32-bit power, taken in two 16-bit
  // halves on one multiplier. The peak and early levels need only the peak, so
  // they are formed in the noise pass and the level step forms the noise
  // level alone.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_step_q  <= PEAK_LOW;
      level_step_q <= LEVEL_FLOOR;
    end else begin
      if (fp_level_clear) begin
        peak_step_q <= PEAK_LOW;
      end else if (fp_level_noise && (peak_step_q != PEAK_DONE)) begin
        peak_step_q <= peak_step_t'(peak_step_q + 1'b1);
      end
      if (!fp_level_form || (level_step_q == LEVEL_SUM)) begin
        level_step_q <= LEVEL_FLOOR;
      end else begin
        level_step_q <= level_step_t'(level_step_q + 1'b1);
      end
    end
  end

  assign level_fp_ready = fp_level_form && (level_step_q == LEVEL_SUM);

  // Choose the factor and the half of the power
  always_comb begin
    factor = cfg_level_noise_factor;
    half   = level_fp_floor[POWER_WIDTH-1:HALF_WIDTH];
    if (fp_level_form) begin
      if (level_step_q == LEVEL_FLOOR) begin
        half = floor_next[HALF_WIDTH-1:0];
      end
    end else begin
      case (peak_step_q)
        PEAK_LOW: begin
          factor = cfg_level_peak_fraction;
          half   = fp_level_peak[HALF_WIDTH-1:0];
        end
        PEAK_HIGH: begin
          factor = cfg_level_peak_fraction;
          half   = fp_level_peak[POWER_WIDTH-1:HALF_WIDTH];
        end
        EARLY_LOW: begin
          factor = cfg_level_early_fraction;
          half   = fp_level_peak[HALF_WIDTH-1:0];
        end
        default: begin
          factor = cfg_level_early_fraction;
          half   = fp_level_peak[POWER_WIDTH-1:HALF_WIDTH];
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (fp_level_form || (fp_level_noise && (peak_step_q < EARLY_SUM))) begin
      partial_q <= factor * half;
    end
  end

  // Add the high half a clock behind the low half
  always_ff @(posedge clk) begin
    if (fp_level_noise) begin
      case (peak_step_q)
        PEAK_HIGH: level_fp_peak <= LEVEL_WIDTH'(partial_q);
        EARLY_LOW: level_fp_peak <= level_fp_peak + {partial_q, HALF_WIDTH'(0)};
        EARLY_HIGH: level_fp_early <= LEVEL_WIDTH'(partial_q);
        EARLY_SUM: level_fp_early <= level_fp_early + {partial_q, HALF_WIDTH'(0)};
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (fp_level_form) begin
      case (level_step_q)
        LEVEL_FLOOR: level_fp_floor <= floor_next;
        LEVEL_HIGH: level_fp_noise <= LEVEL_WIDTH'(partial_q);
        LEVEL_SUM: level_fp_noise <= level_fp_noise + {partial_q, HALF_WIDTH'(0)};
        default: ;
      endcase
    end
  end

endmodule
