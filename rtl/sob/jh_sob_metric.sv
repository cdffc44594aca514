// Normalized metric |C|^2 / (32 E) in 1.15 for the acquisition record, by reciprocal and product.
module jh_sob_metric
  import jh_pkg::*;
  import jh_sob_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                peak_metric_valid,
    input logic [ POWER_W-1:0] peak_metric_power,
    input logic [ENERGY_W-1:0] peak_metric_energy,

    output logic [DB_W-1:0] metric_decide_value
);

  localparam int LATENCY = 9;
  localparam int MANT_W = 18;
  localparam int SEED_INDEX_W = 8;
  localparam int RECIP_W = MANT_W + 1;
  localparam int LOW_W = RECIP_W / 2;
  localparam int SHIFT_W = 8;
  localparam int PRODUCT_W = MANT_W + RECIP_W;
  localparam int POS_E_W = $clog2(ENERGY_W);
  localparam int POS_N_W = $clog2(POWER_W);
  localparam bit [POS_E_W-1:0] ENERGY_TOP = POS_E_W'(ENERGY_W - 1);
  localparam bit [POS_N_W-1:0] POWER_TOP = POS_N_W'(POWER_W - 1);
  localparam logic signed [SHIFT_W-1:0] SHIFT_BASE = 25;  // 2^35 reciprocal scale less 2^10
  localparam logic signed [SHIFT_W-1:0] SHIFT_LIMIT = SHIFT_W'(PRODUCT_W);
  localparam bit [2*MANT_W:0] TWO = {1'b1, {(2 * MANT_W) {1'b0}}};
  localparam bit [PRODUCT_W-1:0] METRIC_MAX = PRODUCT_W'({DB_W{1'b1}});

  function automatic logic [POS_E_W-1:0] top_bit_energy(logic [ENERGY_W-1:0] value);
    logic [POS_E_W-1:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < ENERGY_W; bit_index++) begin
      if (value[bit_index]) position = POS_E_W'(unsigned'(bit_index));
    end
    return position;
  endfunction

  function automatic logic [POS_N_W-1:0] top_bit_power(logic [POWER_W-1:0] value);
    logic [POS_N_W-1:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < POWER_W; bit_index++) begin
      if (value[bit_index]) position = POS_N_W'(unsigned'(bit_index));
    end
    return position;
  endfunction

  logic [LATENCY-1:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:1], peak_metric_valid};
    end
  end

  // STAGE 1: LEADING ONES
  logic [ENERGY_W-1:0] energy_q1;
  logic [POWER_W-1:0] power_q1;
  logic [POS_E_W-1:0] energy_top_q1;
  logic [POS_N_W-1:0] power_top_q1;
  logic zero_q1;

  always_ff @(posedge clk) begin
    if (peak_metric_valid) begin
      energy_q1 <= peak_metric_energy;
      power_q1 <= peak_metric_power;
      energy_top_q1 <= top_bit_energy(peak_metric_energy);
      power_top_q1 <= top_bit_power(peak_metric_power);
      zero_q1 <= (peak_metric_energy == '0) || (peak_metric_power == '0);
    end
  end

  // STAGE 2: MANTISSAS AND SHIFT
  logic [MANT_W-1:0] energy_mant_q2;
  logic [MANT_W-1:0] power_mant_q2;
  logic signed [SHIFT_W-1:0] shift_q2;
  logic zero_q2;
  logic [MANT_W-1:0] energy_mant;
  logic [MANT_W-1:0] power_mant;

  assign energy_mant = MANT_W'((energy_q1 << (ENERGY_TOP - energy_top_q1)) >> (ENERGY_W - MANT_W));
  assign power_mant  = MANT_W'((power_q1 << (POWER_TOP - power_top_q1)) >> (POWER_W - MANT_W));

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      energy_mant_q2 <= energy_mant;
      power_mant_q2 <= power_mant;
      shift_q2 <= SHIFT_BASE + signed'(SHIFT_W'(energy_top_q1)) - signed'(SHIFT_W'(power_top_q1));
      zero_q2 <= zero_q1;
    end
  end

  // STAGES 3 TO 6: RECIPROCAL OF THE ENERGY MANTISSA, SEED AND ONE NEWTON STEP
  logic [MANT_W-1:0] seed;
  logic [MANT_W-1:0] seed_q3;
  logic [MANT_W-1:0] energy_mant_q3;
  logic [2*MANT_W-1:0] check_q4;
  logic [MANT_W-1:0] seed_q4;
  logic [RECIP_W-1:0] correction_q5;
  logic [MANT_W-1:0] seed_q5;
  logic [RECIP_W-1:0] recip_q6;
  logic [MANT_W+RECIP_W-1:0] refined;

  jh_sob_recip_rom u_rom (
      .index(energy_mant_q2[MANT_W-2-:SEED_INDEX_W]),
      .seed (seed)
  );


  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      seed_q3 <= seed;
      energy_mant_q3 <= energy_mant_q2;
    end
    if (valid_q[3]) begin
      check_q4 <= energy_mant_q3 * seed_q3;
      seed_q4  <= seed_q3;
    end
    if (valid_q[4]) begin
      correction_q5 <= RECIP_W'((TWO - {1'b0, check_q4}) >> (MANT_W - 1));
      seed_q5 <= seed_q4;
    end
  end

  assign refined = {1'b0, seed_q5} * correction_q5;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      recip_q6 <= RECIP_W'(refined >> MANT_W);
    end
  end

  // STAGES 2 TO 6: POWER MANTISSA AND SHIFT CARRIED
  logic [MANT_W-1:0] power_mant_q[3:6];
  logic signed [SHIFT_W-1:0] shift_q[3:6];
  logic zero_q[3:6];

  for (genvar stage = 3; stage <= 6; stage++) begin : g_carry
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        power_mant_q[stage] <= (stage == 3) ? power_mant_q2 : power_mant_q[stage-1];
        shift_q[stage] <= (stage == 3) ? shift_q2 : shift_q[stage-1];
        zero_q[stage] <= (stage == 3) ? zero_q2 : zero_q[stage-1];
      end
    end
  end

  // STAGES 7 TO 9: PRODUCT IN TWO HALVES AND SCALE
  logic [MANT_W+LOW_W:0] low_q7;
  logic [PRODUCT_W-LOW_W-1:0] high_q7;
  logic [PRODUCT_W-1:0] product_q8;
  logic signed [SHIFT_W-1:0] shift_q7;
  logic signed [SHIFT_W-1:0] shift_q8;
  logic zero_q7;
  logic zero_q8;
  logic [PRODUCT_W-1:0] scaled;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      low_q7 <= (MANT_W + LOW_W + 1)'(power_mant_q[6]) * (MANT_W + LOW_W + 1)'(recip_q6[LOW_W-1:0]);
      high_q7 <= (PRODUCT_W - LOW_W)'(power_mant_q[6]) * (PRODUCT_W - LOW_W)'(recip_q6[RECIP_W-1:LOW_W]);
      shift_q7 <= shift_q[6];
      zero_q7 <= zero_q[6];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      product_q8 <= (PRODUCT_W'(high_q7) << LOW_W) + PRODUCT_W'(low_q7);
      shift_q8 <= shift_q7;
      zero_q8 <= zero_q7;
    end
  end

  assign scaled = product_q8 >> shift_q8[SHIFT_W-2:0];

  always_ff @(posedge clk) begin
    if (valid_q[8]) begin
      if (zero_q8 || shift_q8 > SHIFT_LIMIT) begin
        metric_decide_value <= '0;
      end else if (shift_q8 <= 0 || scaled > METRIC_MAX) begin
        metric_decide_value <= '1;
      end else begin
        metric_decide_value <= DB_W'(scaled);
      end
    end
  end

endmodule
