// Queue of completed bursts toward the reader, each joined to the plan fields kept from its arm.
module jh_out_done
  import jh_pkg::*;
  import jh_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Broadcast command, of which the queue keeps the plan fields.
    input logic plan_all_arm_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input jh_arm_t plan_all_arm,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                   writer_done_read,
    input logic       [CTX_W-1:0] writer_done_read_ctx,
    input logic                   writer_done_push,
    input out_burst_t             writer_done_burst,

    output logic      done_reader_valid,
    output out_done_t done_reader_entry,
    input  logic      reader_done_pop
);

  localparam int DONE_DEPTH = 1024;

  // PLAN FIELDS PER CONTEXT
  out_plan_t arm_plan;
  out_plan_t plan_rdata;

  always_comb begin
    arm_plan.frame = plan_all_arm.frame;
    arm_plan.index = plan_all_arm.index;
    arm_plan.bin = plan_all_arm.entry.bin;
    arm_plan.rate = plan_all_arm.entry.rate;
    arm_plan.modulation = plan_all_arm.entry.modulation;
    arm_plan.length = plan_all_arm.entry.length;
    arm_plan.tick = plan_all_arm.entry.tick;
  end

  jh_ram_1r1w #(
      .DEPTH(NUM_CTX),
      .WIDTH($bits(out_plan_t))
  ) u_plan_ram (
      .clk    (clk),
      .wr_en  (plan_all_arm_valid),
      .wr_addr(plan_all_arm.ctx),
      .wr_data(arm_plan),
      .rd_en  (writer_done_read),
      .rd_addr(writer_done_read_ctx),
      .rd_data(plan_rdata)
  );

  // COMPLETED BURSTS
  out_done_t done_entry;
  // The fill level is watched by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic done_full;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    done_entry.frame      = plan_rdata.frame;
    done_entry.index      = plan_rdata.index;
    done_entry.bin        = plan_rdata.bin;
    done_entry.rate       = plan_rdata.rate;
    done_entry.modulation = plan_rdata.modulation;
    done_entry.length     = plan_rdata.length;
    done_entry.tick       = plan_rdata.tick;
    done_entry.ctx        = writer_done_burst.ctx;
    done_entry.head       = writer_done_burst.head;
    done_entry.used       = writer_done_burst.used;
    done_entry.llr_count  = writer_done_burst.llr_count;
    done_entry.dropped    = writer_done_burst.dropped;
  end

  jh_out_fifo #(
      .DEPTH(DONE_DEPTH),
      .WIDTH($bits(out_done_t))
  ) u_done_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (writer_done_push),
      .push_data (done_entry),
      .full      (done_full),
      .head_valid(done_reader_valid),
      .head_data (done_reader_entry),
      .pop       (reader_done_pop)
  );

endmodule
