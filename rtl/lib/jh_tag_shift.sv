// Valid flags and tags that travel in step with the stages of a pipeline.
module jh_tag_shift #(
    parameter int STAGES = 2,
    parameter int TAG_W  = 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid,
    input  logic [           TAG_W-1:0]  in_tag,
    input  logic                         flush,        // drops every stage in flight
    output logic [          STAGES-1:0]  stage_valid,
    output logic [STAGES-1:0][TAG_W-1:0] stage_tag
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-2:0] & {(STAGES - 1) {!flush}}, in_valid};
    end
  end

  // A tag moves with its flag and holds while the stage behind it is empty.
  always_ff @(posedge clk) begin
    if (in_valid) begin
      stage_tag[0] <= in_tag;
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      if (stage_valid[stage-1]) begin
        stage_tag[stage] <= stage_tag[stage-1];
      end
    end
  end

endmodule
