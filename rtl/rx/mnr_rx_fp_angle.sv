// First-path phase difference

module mnr_rx_fp_angle
  import mnr_pkg::*;
#(
    parameter type estimate_t = mnr_iq27_t,
    parameter int NORM_WIDTH = 16,
    localparam int ANGLE_WIDTH = 16,
    localparam int ESTIMATE_WIDTH = $bits(estimate_t) / 2
) (
    input logic clk,
    input logic rst_n,

    input logic                         stamp_angle_flush,
    input logic                         stamp_angle_start,
    input estimate_t [NUM_ANTENNAS-1:0] stamp_angle_h,

    output logic                   angle_stamp_valid,
    output logic [ANGLE_WIDTH-1:0] angle_stamp_angle
);

  localparam int NORM_SHIFT_WIDTH = $clog2(ESTIMATE_WIDTH);
  localparam int PRODUCT_WIDTH = 2 * NORM_WIDTH;
  localparam int IN_WIDTH = PRODUCT_WIDTH + 1;

  // Steps of one angle, one a clock
  localparam int STEP_PRODUCT_II = 0;
  localparam int STEP_PRODUCT_QQ = 1;
  localparam int STEP_PRODUCT_QI = 2;
  localparam int STEP_PRODUCT_IQ = 3;
  localparam int STEP_SUBTRACT = 4;
  localparam int STEP_CORDIC = 5;
  localparam int CORDIC_LATENCY = CORDIC_ITERATIONS + 2;
  localparam int STEP_RESULT = STEP_CORDIC + CORDIC_LATENCY;
  localparam int STEP_WIDTH = $clog2(STEP_RESULT + 1);

  logic [NUM_ANTENNAS-1:0][ESTIMATE_WIDTH-1:0] spread;
  logic [NUM_ANTENNAS-1:0][NORM_SHIFT_WIDTH-1:0] norm_shift;
  logic active_q;
  logic [STEP_WIDTH-1:0] step_q;
  logic signed [NORM_WIDTH-1:0] norm_i_q[NUM_ANTENNAS];
  logic signed [NORM_WIDTH-1:0] norm_q_q[NUM_ANTENNAS];
  logic signed [NORM_WIDTH-1:0] left;
  logic signed [NORM_WIDTH-1:0] right;
  logic signed [PRODUCT_WIDTH-1:0] product_q;
  logic signed [IN_WIDTH-1:0] real_q;
  logic signed [IN_WIDTH-1:0] imaginary_q;

  // Find the shift that brings each antenna into 16 bits
  // Each antenna is scaled on its own, which keeps the angle of the product.
  always_comb begin
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      spread[a] = (stamp_angle_h[a].i ^ {ESTIMATE_WIDTH{stamp_angle_h[a].i[ESTIMATE_WIDTH-1]}})
                | (stamp_angle_h[a].q ^ {ESTIMATE_WIDTH{stamp_angle_h[a].q[ESTIMATE_WIDTH-1]}});
      norm_shift[a] = '0;
      for (int b = NORM_WIDTH - 1; b < ESTIMATE_WIDTH; b++) begin
        if (spread[a][b]) begin
          norm_shift[a] = NORM_SHIFT_WIDTH'(b - NORM_WIDTH + 2);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stamp_angle_start) begin
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        norm_i_q[a] <= NORM_WIDTH'(stamp_angle_h[a].i >>> norm_shift[a]);
        norm_q_q[a] <= NORM_WIDTH'(stamp_angle_h[a].q >>> norm_shift[a]);
      end
    end
  end

  // Step sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      step_q   <= '0;
    end else if (stamp_angle_flush) begin
      active_q <= 1'b0;
      step_q   <= '0;
    end else if (stamp_angle_start) begin
      active_q <= 1'b1;
      step_q   <= '0;
    end else if (active_q) begin
      step_q <= step_q + 1'b1;
      if (step_q == STEP_WIDTH'(STEP_RESULT)) begin
        active_q <= 1'b0;
      end
    end
  end

  // Multiply antenna 0 by the conjugate of antenna 1, one product a clock
  always_comb begin
    left  = norm_q_q[0];
    right = norm_q_q[1];
    case (step_q)
      STEP_WIDTH'(STEP_PRODUCT_II): begin
        left  = norm_i_q[0];
        right = norm_i_q[1];
      end
      STEP_WIDTH'(STEP_PRODUCT_QI): begin
        right = norm_i_q[1];
      end
      STEP_WIDTH'(STEP_PRODUCT_IQ): begin
        left = norm_i_q[0];
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (active_q && (step_q <= STEP_WIDTH'(STEP_PRODUCT_IQ))) begin
      product_q <= left * right;
    end
  end

  // Sum the products a clock behind the multiplier
  always_ff @(posedge clk) begin
    if (active_q) begin
      case (step_q)
        STEP_WIDTH'(STEP_PRODUCT_QQ): real_q <= IN_WIDTH'(product_q);
        STEP_WIDTH'(STEP_PRODUCT_QI): real_q <= real_q + IN_WIDTH'(product_q);
        STEP_WIDTH'(STEP_PRODUCT_IQ): imaginary_q <= IN_WIDTH'(product_q);
        STEP_WIDTH'(STEP_SUBTRACT): imaginary_q <= imaginary_q - IN_WIDTH'(product_q);
        default: ;
      endcase
    end
  end

  // Angle of the product
  // The CORDIC takes two clocks more than it needs, to keep the latency of the
  // angle. Restarting the steps also drops an angle in flight.
  // verilator lint_off UNUSEDSIGNAL
  logic cordic_busy;
  logic cordic_tag;
  // verilator lint_on UNUSEDSIGNAL

  mnr_cordic #(
      .IN_WIDTH(IN_WIDTH),
      .LATENCY (CORDIC_LATENCY)
  ) u_cordic (
      .clk                (clk),
      .rst_n              (rst_n),
      .client_cordic_flush(stamp_angle_flush || stamp_angle_start),
      .client_cordic_valid(active_q && (step_q == STEP_WIDTH'(STEP_CORDIC))),
      .client_cordic_i    (real_q),
      .client_cordic_q    (imaginary_q),
      .client_cordic_tag  (1'b0),
      .cordic_client_busy (cordic_busy),
      .cordic_client_valid(angle_stamp_valid),
      .cordic_client_angle(angle_stamp_angle),
      .cordic_client_tag  (cordic_tag)
  );

endmodule
