`include "vn_assert.svh"

module vn_eq_mem_top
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

  // memory master, read channels
  output logic                     m_axi_arvalid_o,
  input  logic                     m_axi_arready_i,
  output logic [AXI_ID_W-1:0]      m_axi_arid_o,
  output logic [AXI_ADDR_W-1:0]    m_axi_araddr_o,
  output logic [AXI_LEN_W-1:0]     m_axi_arlen_o,
  output logic [2:0]               m_axi_arsize_o,
  output logic [1:0]               m_axi_arburst_o,
  output logic [3:0]               m_axi_arcache_o,
  output logic [2:0]               m_axi_arprot_o,
  input  logic                     m_axi_rvalid_i,
  output logic                     m_axi_rready_o,
  input  logic [AXI_ID_W-1:0]      m_axi_rid_i,
  input  logic [AXI_DATA_W-1:0]    m_axi_rdata_i,
  input  logic [1:0]               m_axi_rresp_i,
  input  logic                     m_axi_rlast_i,

  // memory master, write channels
  output logic                     m_axi_awvalid_o,
  input  logic                     m_axi_awready_i,
  output logic [AXI_ID_W-1:0]      m_axi_awid_o,
  output logic [AXI_ADDR_W-1:0]    m_axi_awaddr_o,
  output logic [AXI_LEN_W-1:0]     m_axi_awlen_o,
  output logic [2:0]               m_axi_awsize_o,
  output logic [1:0]               m_axi_awburst_o,
  output logic [3:0]               m_axi_awcache_o,
  output logic [2:0]               m_axi_awprot_o,
  output logic                     m_axi_wvalid_o,
  input  logic                     m_axi_wready_i,
  output logic [AXI_DATA_W-1:0]    m_axi_wdata_o,
  output logic [AXI_STRB_W-1:0]    m_axi_wstrb_o,
  output logic                     m_axi_wlast_o,
  input  logic                     m_axi_bvalid_i,
  output logic                     m_axi_bready_o,
  input  logic [AXI_ID_W-1:0]      m_axi_bid_i,
  input  logic [1:0]               m_axi_bresp_i,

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
  logic           src_rd_err;
  logic           src_idle;

  logic           snk_entry_valid;
  vn_outq_entry_t snk_entry;
  logic           snk_entry_ready;
  logic           snk_wr_err;
  logic           snk_done;
  logic           snk_idle;

  logic           rdma_stop;

  // a soft reset ends the record's reads like a write error does
  assign rdma_stop = src_stop || bus_abort;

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
    .src_rd_err_i      (src_rd_err),
    .src_len_err_i     (1'b0),
    .src_idle_i        (src_idle),
    .snk_entry_valid_o (snk_entry_valid),
    .snk_entry_o       (snk_entry),
    .snk_entry_ready_i (snk_entry_ready),
    .snk_wr_err_i      (snk_wr_err),
    .snk_done_i        (snk_done),
    .snk_idle_i        (snk_idle)
  );

  // record input
  vn_rdma u_rdma (
    .clk_i           (clk_i),
    .rst_ni          (rst_sync_n),
    .clear_i         (bus_clear),
    .start_i         (rec_start),
    .desc_i          (rec_desc),
    .stop_i          (rdma_stop),
    .m_axi_arvalid_o (m_axi_arvalid_o),
    .m_axi_arready_i (m_axi_arready_i),
    .m_axi_arid_o    (m_axi_arid_o),
    .m_axi_araddr_o  (m_axi_araddr_o),
    .m_axi_arlen_o   (m_axi_arlen_o),
    .m_axi_arsize_o  (m_axi_arsize_o),
    .m_axi_arburst_o (m_axi_arburst_o),
    .m_axi_arcache_o (m_axi_arcache_o),
    .m_axi_arprot_o  (m_axi_arprot_o),
    .m_axi_rvalid_i  (m_axi_rvalid_i),
    .m_axi_rready_o  (m_axi_rready_o),
    .m_axi_rid_i     (m_axi_rid_i),
    .m_axi_rdata_i   (m_axi_rdata_i),
    .m_axi_rresp_i   (m_axi_rresp_i),
    .m_axi_rlast_i   (m_axi_rlast_i),
    .beat_valid_o    (src_beat_valid),
    .beat_o          (src_beat),
    .beat_ready_i    (src_beat_ready),
    .rd_err_o        (src_rd_err),
    .idle_o          (src_idle)
  );

  // result output
  vn_wdma u_wdma (
    .clk_i           (clk_i),
    .rst_ni          (rst_sync_n),
    .clear_i         (bus_clear),
    .start_i         (rec_start),
    .desc_i          (rec_desc),
    .abort_i         (bus_abort),
    .entry_valid_i   (snk_entry_valid),
    .entry_i         (snk_entry),
    .entry_ready_o   (snk_entry_ready),
    .m_axi_awvalid_o (m_axi_awvalid_o),
    .m_axi_awready_i (m_axi_awready_i),
    .m_axi_awid_o    (m_axi_awid_o),
    .m_axi_awaddr_o  (m_axi_awaddr_o),
    .m_axi_awlen_o   (m_axi_awlen_o),
    .m_axi_awsize_o  (m_axi_awsize_o),
    .m_axi_awburst_o (m_axi_awburst_o),
    .m_axi_awcache_o (m_axi_awcache_o),
    .m_axi_awprot_o  (m_axi_awprot_o),
    .m_axi_wvalid_o  (m_axi_wvalid_o),
    .m_axi_wready_i  (m_axi_wready_i),
    .m_axi_wdata_o   (m_axi_wdata_o),
    .m_axi_wstrb_o   (m_axi_wstrb_o),
    .m_axi_wlast_o   (m_axi_wlast_o),
    .m_axi_bvalid_i  (m_axi_bvalid_i),
    .m_axi_bready_o  (m_axi_bready_o),
    .m_axi_bid_i     (m_axi_bid_i),
    .m_axi_bresp_i   (m_axi_bresp_i),
    .wr_err_o        (snk_wr_err),
    .done_o          (snk_done),
    .idle_o          (snk_idle)
  );

endmodule
