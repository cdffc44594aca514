// Acquisition sums of one hypothesis, turned by (1 - j) / sqrt(2) and rounded.
module jh_sob_rotate
  import jh_pkg::*;
  import jh_sob_pkg::*;
(
    input logic clk,

    input  logic          [3:0]                   enable,  // one per stage
    input  sob_seg_t      [1:0][NUM_SEGMENTS-1:0] sums,    // [on-time or mid]
    output sob_acq_pair_t                         rotated
);

  localparam int ONTIME = 0;
  localparam int MID = 1;
  localparam int ROT_SUM_W = SEG_W + 1;
  localparam int ROT_PROD_W = ROT_SUM_W + ROT_W;

  // The rotation takes off the diagonal of the preamble. The constant product is formed on
  // the two bytes of the constant and added a stage later.
  localparam logic signed [ROT_PROD_W-1:0] ROT_HALF = ROT_PROD_W'(1) <<< (ROT_FRAC - 1);
  localparam logic signed [ROT_W-1:0] ROT_HIGH = ROT_W'(ROT_CONST >> 8);
  localparam logic signed [ROT_W-1:0] ROT_LOW = ROT_W'(ROT_CONST % 256);

  // STAGE 1: RE + IM AND IM - RE
  logic signed [ROT_SUM_W-1:0] rotate_q1[2][NUM_SEGMENTS][2];

  always_ff @(posedge clk) begin
    if (enable[0]) begin
      for (int phase = 0; phase < 2; phase++) begin
        for (int segment = 0; segment < NUM_SEGMENTS; segment++) begin
          rotate_q1[phase][segment][0] <= ROT_SUM_W'(sums[phase][segment].re) +
              ROT_SUM_W'(sums[phase][segment].im);
          rotate_q1[phase][segment][1] <= ROT_SUM_W'(sums[phase][segment].im) -
              ROT_SUM_W'(sums[phase][segment].re);
        end
      end
    end
  end

  // STAGE 2: BYTE PRODUCTS
  logic signed [ROT_PROD_W-1:0] high_q2[2][NUM_SEGMENTS][2];
  logic signed [ROT_PROD_W-1:0] low_q2 [2][NUM_SEGMENTS][2];

  always_ff @(posedge clk) begin
    if (enable[1]) begin
      for (int phase = 0; phase < 2; phase++) begin
        for (int segment = 0; segment < NUM_SEGMENTS; segment++) begin
          for (int part = 0; part < 2; part++) begin
            high_q2[phase][segment][part] <=
                ROT_PROD_W'(rotate_q1[phase][segment][part]) * ROT_PROD_W'(ROT_HIGH);
            low_q2[phase][segment][part] <=
                ROT_PROD_W'(rotate_q1[phase][segment][part]) * ROT_PROD_W'(ROT_LOW);
          end
        end
      end
    end
  end

  // STAGE 3: PRODUCT
  logic signed [ROT_PROD_W-1:0] product_q3[2][NUM_SEGMENTS][2];

  always_ff @(posedge clk) begin
    if (enable[2]) begin
      for (int phase = 0; phase < 2; phase++) begin
        for (int segment = 0; segment < NUM_SEGMENTS; segment++) begin
          for (int part = 0; part < 2; part++) begin
            product_q3[phase][segment][part] <=
                (high_q2[phase][segment][part] <<< 8) + low_q2[phase][segment][part];
          end
        end
      end
    end
  end

  // STAGE 4: ROUNDING
  function automatic logic signed [ACQ_SUM_W-1:0] round_rot(logic signed [ROT_PROD_W-1:0] product);
    return ACQ_SUM_W'((product + ROT_HALF) >>> ROT_FRAC);
  endfunction

  always_ff @(posedge clk) begin
    if (enable[3]) begin
      for (int segment = 0; segment < NUM_SEGMENTS; segment++) begin
        rotated.seg_on[segment].re  <= round_rot(product_q3[ONTIME][segment][0]);
        rotated.seg_on[segment].im  <= round_rot(product_q3[ONTIME][segment][1]);
        rotated.seg_mid[segment].re <= round_rot(product_q3[MID][segment][0]);
        rotated.seg_mid[segment].im <= round_rot(product_q3[MID][segment][1]);
      end
    end
  end

endmodule
