`include "vn_assert.svh"

module vn_eq_stream_top
  import vn_eq_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,

  // host port
  input  logic                     s_axil_awvalid_i,
  output logic                     s_axil_awready_o,
  input  logic [AXIL_ADDR_W-1:0]   s_axil_awaddr_i,
  input  logic [2:0]               s_axil_awprot_i,
  input  logic                     s_axil_wvalid_i,
  output logic                     s_axil_wready_o,
  input  logic [AXIL_DATA_W-1:0]   s_axil_wdata_i,
  input  logic [AXIL_STRB_W-1:0]   s_axil_wstrb_i,
  output logic                     s_axil_bvalid_o,
  input  logic                     s_axil_bready_i,
  output logic [1:0]               s_axil_bresp_o,
  input  logic                     s_axil_arvalid_i,
  output logic                     s_axil_arready_o,
  input  logic [AXIL_ADDR_W-1:0]   s_axil_araddr_i,
  input  logic [2:0]               s_axil_arprot_i,
  output logic                     s_axil_rvalid_o,
  input  logic                     s_axil_rready_i,
  output logic [AXIL_DATA_W-1:0]   s_axil_rdata_o,
  output logic [1:0]               s_axil_rresp_o,

  // capture stream in
  input  logic                     s_axis_tvalid_i,
  output logic                     s_axis_tready_o,
  input  logic [AXI_DATA_W-1:0]    s_axis_tdata_i,
  input  logic [AXI_STRB_W-1:0]    s_axis_tkeep_i,
  input  logic                     s_axis_tlast_i,

  // result stream out
  output logic                     m_axis_tvalid_o,
  input  logic                     m_axis_tready_i,
  output logic [AXI_DATA_W-1:0]    m_axis_tdata_o,
  output logic [AXI_STRB_W-1:0]    m_axis_tkeep_o,
  output logic                     m_axis_tlast_o,
  output logic [STREAM_USER_W-1:0] m_axis_tuser_o,

  output logic                     irq_o
);

  logic           rst_sync_n;

  logic           rec_start;
  vn_desc_t       rec_desc;
  logic           src_stop;
  logic           bus_abort;
  logic           bus_clear;

  logic           src_beat_valid;
  vn_beat_t       src_beat;
  logic           src_beat_ready;
  logic           src_len_err;
  logic           src_idle;

  logic           snk_entry_valid;
  vn_outq_entry_t snk_entry;
  logic           snk_entry_ready;
  logic           snk_done;
  logic           snk_idle;

  vn_rst_sync u_rst_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_sync_n)
  );

  vn_eq_core u_core (
    .clk_i             (clk_i),
    .rst_ni            (rst_sync_n),
    .s_axil_awvalid_i  (s_axil_awvalid_i),
    .s_axil_awready_o  (s_axil_awready_o),
    .s_axil_awaddr_i   (s_axil_awaddr_i),
    .s_axil_awprot_i   (s_axil_awprot_i),
    .s_axil_wvalid_i   (s_axil_wvalid_i),
    .s_axil_wready_o   (s_axil_wready_o),
    .s_axil_wdata_i    (s_axil_wdata_i),
    .s_axil_wstrb_i    (s_axil_wstrb_i),
    .s_axil_bvalid_o   (s_axil_bvalid_o),
    .s_axil_bready_i   (s_axil_bready_i),
    .s_axil_bresp_o    (s_axil_bresp_o),
    .s_axil_arvalid_i  (s_axil_arvalid_i),
    .s_axil_arready_o  (s_axil_arready_o),
    .s_axil_araddr_i   (s_axil_araddr_i),
    .s_axil_arprot_i   (s_axil_arprot_i),
    .s_axil_rvalid_o   (s_axil_rvalid_o),
    .s_axil_rready_i   (s_axil_rready_i),
    .s_axil_rdata_o    (s_axil_rdata_o),
    .s_axil_rresp_o    (s_axil_rresp_o),
    .irq_o             (irq_o),
    .rec_start_o       (rec_start),
    .rec_desc_o        (rec_desc),
    .src_stop_o        (src_stop),
    .bus_abort_o       (bus_abort),
    .bus_clear_o       (bus_clear),
    .src_beat_valid_i  (src_beat_valid),
    .src_beat_i        (src_beat),
    .src_beat_ready_o  (src_beat_ready),
    .src_rd_err_i      (1'b0),
    .src_len_err_i     (src_len_err),
    .src_idle_i        (src_idle),
    .snk_entry_valid_o (snk_entry_valid),
    .snk_entry_o       (snk_entry),
    .snk_entry_ready_i (snk_entry_ready),
    .snk_wr_err_i      (1'b0),
    .snk_done_i        (snk_done),
    .snk_idle_i        (snk_idle)
  );

  // capture input
  vn_sin u_sin (
    .clk_i           (clk_i),
    .rst_ni          (rst_sync_n),
    .clear_i         (bus_clear),
    .start_i         (rec_start),
    .desc_i          (rec_desc),
    .stop_i          (src_stop),
    .abort_i         (bus_abort),
    .s_axis_tvalid_i (s_axis_tvalid_i),
    .s_axis_tready_o (s_axis_tready_o),
    .s_axis_tdata_i  (s_axis_tdata_i),
    .s_axis_tkeep_i  (s_axis_tkeep_i),
    .s_axis_tlast_i  (s_axis_tlast_i),
    .beat_valid_o    (src_beat_valid),
    .beat_o          (src_beat),
    .beat_ready_i    (src_beat_ready),
    .len_err_o       (src_len_err),
    .idle_o          (src_idle)
  );

  // result stream
  vn_sout u_sout (
    .clk_i           (clk_i),
    .rst_ni          (rst_sync_n),
    .clear_i         (bus_clear),
    .start_i         (rec_start),
    .abort_i         (bus_abort),
    .entry_valid_i   (snk_entry_valid),
    .entry_i         (snk_entry),
    .entry_ready_o   (snk_entry_ready),
    .m_axis_tvalid_o (m_axis_tvalid_o),
    .m_axis_tready_i (m_axis_tready_i),
    .m_axis_tdata_o  (m_axis_tdata_o),
    .m_axis_tkeep_o  (m_axis_tkeep_o),
    .m_axis_tlast_o  (m_axis_tlast_o),
    .m_axis_tuser_o  (m_axis_tuser_o),
    .done_o          (snk_done),
    .idle_o          (snk_idle)
  );

endmodule
