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

  localparam int LATENCY = 8;
  localparam int MANT_W = 18;
  localparam int SEED_INDEX_W = 8;
  localparam int RECIP_W = MANT_W + 1;
  localparam int SHIFT_W = 8;
  localparam int PROD_W = MANT_W + RECIP_W;
  localparam int POS_E_W = $clog2(ENERGY_W);
  localparam int POS_N_W = $clog2(POWER_W);

  function automatic logic [POS_E_W-1:0] top_bit_energy(logic [ENERGY_W-1:0] value);
    logic [POS_E_W-1:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < ENERGY_W; bit_index++) begin
      if (value[bit_index]) position = POS_E_W'(bit_index);
    end
    return position;
  endfunction

  function automatic logic [POS_N_W-1:0] top_bit_power(logic [POWER_W-1:0] value);
    logic [POS_N_W-1:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < POWER_W; bit_index++) begin
      if (value[bit_index]) position = POS_N_W'(bit_index);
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
  logic [ENERGY_W-1:0] energy_aligned;
  logic [POWER_W-1:0] power_aligned;

  assign energy_aligned = energy_q1 << (POS_E_W'(ENERGY_W - 1) - energy_top_q1);
  assign power_aligned  = power_q1 << (POS_N_W'(POWER_W - 1) - power_top_q1);

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      energy_mant_q2 <= energy_aligned[ENERGY_W-1-:MANT_W];
      power_mant_q2 <= power_aligned[POWER_W-1-:MANT_W];
      shift_q2 <= SHIFT_W'(25) + SHIFT_W'(energy_top_q1) - SHIFT_W'(power_top_q1);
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
  logic [2*MANT_W:0] two_minus;

  jh_sob_recip_rom u_rom (
      .index(energy_mant_q2[MANT_W-2-:SEED_INDEX_W]),
      .seed (seed)
  );

  assign two_minus = (2 * MANT_W + 1)'(1) << (2 * MANT_W);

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
      correction_q5 <= RECIP_W'((two_minus - (2 * MANT_W + 1)'(check_q4)) >> (MANT_W - 1));
      seed_q5 <= seed_q4;
    end
  end

  assign refined = seed_q5 * correction_q5;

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

  // STAGES 7 AND 8: PRODUCT AND SCALE
  logic [PROD_W-1:0] product_q7;
  logic signed [SHIFT_W-1:0] shift_q7;
  logic zero_q7;
  logic [PROD_W-1:0] scaled;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      product_q7 <= power_mant_q[6] * recip_q6;
      shift_q7 <= shift_q[6];
      zero_q7 <= zero_q[6];
    end
  end

  assign scaled = product_q7 >> shift_q7[SHIFT_W-2:0];

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      if (zero_q7 || shift_q7 > SHIFT_W'(PROD_W)) begin
        metric_decide_value <= '0;
      end else if (shift_q7 <= 0 || scaled > PROD_W'({DB_W{1'b1}})) begin
        metric_decide_value <= '1;
      end else begin
        metric_decide_value <= DB_W'(scaled);
      end
    end
  end

endmodule
