// Soft-bit buffer: reservation, per-context packing, paged storage and the packet stream.
module jh_out
  import jh_pkg::*;
  import jh_out_pkg::*;
#(
    parameter int NUM_PAGES = OUT_PAGES  // smaller only in unit tests
) (
    input logic clk,
    input logic rst_n,
    input logic dp_rst_n,
    input logic dp_hold,

    input logic    plan_all_arm_valid,
    input jh_arm_t plan_all_arm,

    input logic        [NUM_PIPES-1:0] sob_all_outcome_valid,
    input jh_outcome_t [NUM_PIPES-1:0] sob_all_outcome,

    input logic          [NUM_LANES-1:0] demap_out_valid,
    input jh_llr_group_t [NUM_LANES-1:0] demap_out_llr,

    output logic           out_report_valid,
    output jh_reserve_t    out_report_reserve,
    output jh_out_status_t out_host_status,

    output logic                   m_axis_llr_tvalid,
    input  logic                   m_axis_llr_tready,
    output logic [     AXIS_W-1:0] m_axis_llr_tdata,
    output logic [AXIS_KEEP_W-1:0] m_axis_llr_tkeep,
    output logic                   m_axis_llr_tlast,
    output logic                   m_axis_llr_tuser
);

  // LANES
  logic lanes_writer_valid;
  out_beat_t lanes_writer_beat;
  logic [LLR_PER_BEAT-1:0][LLR_W-1:0] lanes_store_data;
  logic writer_lanes_advance;

  jh_out_lanes u_lanes (
      .clk                 (clk),
      .rst_n               (dp_rst_n),
      .demap_out_valid     (demap_out_valid),
      .demap_out_llr       (demap_out_llr),
      .lanes_writer_valid  (lanes_writer_valid),
      .lanes_writer_beat   (lanes_writer_beat),
      .lanes_store_data    (lanes_store_data),
      .writer_lanes_advance(writer_lanes_advance)
  );

  // RESERVATION
  logic reserve_writer_valid;
  out_grant_t reserve_writer_grant;
  out_return_t writer_reserve_return;
  logic [FREE_W-1:0] reserve_status_free;
  logic page_free;

  jh_out_reserve #(
      .NUM_PAGES(NUM_PAGES)
  ) u_reserve (
      .clk                  (clk),
      .rst_n                (rst_n),
      .plan_all_arm_valid   (plan_all_arm_valid),
      .plan_all_arm         (plan_all_arm),
      .writer_reserve_return(writer_reserve_return),
      .reader_reserve_free  (page_free),
      .reserve_writer_valid (reserve_writer_valid),
      .reserve_writer_grant (reserve_writer_grant),
      .out_report_valid     (out_report_valid),
      .out_report_reserve   (out_report_reserve),
      .reserve_status_free  (reserve_status_free)
  );

  // WRITER
  logic store_writer_pool_valid;
  logic [PAGE_W-1:0] store_writer_pool_page;
  out_write_t writer_store_write;
  logic writer_done_read;
  logic [CTX_W-1:0] writer_done_read_ctx;
  logic writer_done_push;
  out_burst_t writer_done_burst;

  jh_out_writer u_writer (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .dp_hold                (dp_hold),
      .reserve_writer_valid   (reserve_writer_valid),
      .reserve_writer_grant   (reserve_writer_grant),
      .sob_all_outcome_valid  (sob_all_outcome_valid),
      .sob_all_outcome        (sob_all_outcome),
      .lanes_writer_valid     (lanes_writer_valid),
      .lanes_writer_beat      (lanes_writer_beat),
      .writer_lanes_advance   (writer_lanes_advance),
      .store_writer_pool_valid(store_writer_pool_valid),
      .store_writer_pool_page (store_writer_pool_page),
      .writer_store_write     (writer_store_write),
      .writer_reserve_return  (writer_reserve_return),
      .writer_done_read       (writer_done_read),
      .writer_done_read_ctx   (writer_done_read_ctx),
      .writer_done_push       (writer_done_push),
      .writer_done_burst      (writer_done_burst)
  );

  // STORAGE
  logic reader_read;
  logic [PAGE_W+WORD_W-1:0] reader_addr;
  logic [PAGE_W+WORD_W-1:0] reader_addr_next;
  logic reader_hold;
  logic [AXIS_W-1:0] reader_rdata;
  logic link_read;
  logic [PAGE_W-1:0] link_addr;
  logic [PAGE_W-1:0] link_rdata;
  logic [PAGE_W-1:0] page_free_num;

  jh_out_store #(
      .NUM_PAGES(NUM_PAGES)
  ) u_store (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .writer_store_write     (writer_store_write),
      .lanes_store_data       (lanes_store_data),
      .store_writer_pool_valid(store_writer_pool_valid),
      .store_writer_pool_page (store_writer_pool_page),
      .reader_read            (reader_read),
      .reader_addr            (reader_addr),
      .reader_addr_next       (reader_addr_next),
      .reader_hold            (reader_hold),
      .reader_rdata           (reader_rdata),
      .link_read              (link_read),
      .link_addr              (link_addr),
      .link_rdata             (link_rdata),
      .page_free              (page_free),
      .page_free_num          (page_free_num)
  );

  // COMPLETED BURSTS
  logic done_valid;
  out_done_t done_head;
  logic done_pop;

  jh_out_done u_done (
      .clk                 (clk),
      .rst_n               (rst_n),
      .plan_all_arm_valid  (plan_all_arm_valid),
      .plan_all_arm        (plan_all_arm),
      .writer_done_read    (writer_done_read),
      .writer_done_read_ctx(writer_done_read_ctx),
      .writer_done_push    (writer_done_push),
      .writer_done_burst   (writer_done_burst),
      .done_reader_valid   (done_valid),
      .done_reader_entry   (done_head),
      .reader_done_pop     (done_pop)
  );

  // READER
  logic [31:0] packets_sent;
  logic [31:0] bursts_dropped;

  jh_out_reader u_reader (
      .clk              (clk),
      .rst_n            (rst_n),
      .done_valid       (done_valid),
      .done_entry       (done_head),
      .done_pop         (done_pop),
      .buffer_hold      (reader_hold),
      .buffer_read      (reader_read),
      .buffer_addr      (reader_addr),
      .buffer_addr_next (reader_addr_next),
      .buffer_rdata     (reader_rdata),
      .link_read        (link_read),
      .link_addr        (link_addr),
      .link_rdata       (link_rdata),
      .page_free        (page_free),
      .page_free_num    (page_free_num),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tkeep (m_axis_llr_tkeep),
      .m_axis_llr_tlast (m_axis_llr_tlast),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .packets_sent     (packets_sent),
      .bursts_dropped   (bursts_dropped)
  );

  // STATUS
  always_comb begin
    out_host_status.free_pages     = 16'(reserve_status_free);
    out_host_status.packets_sent   = packets_sent;
    out_host_status.bursts_dropped = bursts_dropped;
  end

endmodule
