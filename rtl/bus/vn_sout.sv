`include "vn_assert.svh"

module vn_sout
  import vn_eq_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic clear_i,
    input logic start_i,
    input logic abort_i,

    input  logic           entry_valid_i,
    input  vn_outq_entry_t entry_i,
    output logic           entry_ready_o,

    output logic                     m_axis_tvalid_o,
    input  logic                     m_axis_tready_i,
    output logic [   AXI_DATA_W-1:0] m_axis_tdata_o,
    output logic [   AXI_STRB_W-1:0] m_axis_tkeep_o,
    output logic                     m_axis_tlast_o,
    output logic [STREAM_USER_W-1:0] m_axis_tuser_o,

    output logic done_o,
    output logic idle_o
);

  localparam int unsigned SYM_BYTES = 8;
  localparam int unsigned DEC_BYTES = 2;
  localparam int unsigned DEC_BASE = VEC_SYMBOLS * SYM_BYTES;

  localparam int unsigned USER_SOR = 0;
  localparam int unsigned USER_EOR = 1;
  localparam int unsigned USER_ERR = 2;
  localparam int unsigned USER_ABORT = 3;
  localparam int unsigned USER_LOCK = 4;
  localparam int unsigned USER_SLIP = 6;
  localparam logic [STREAM_USER_W-1:0] CLOSE_USER = STREAM_USER_W'((1 << USER_ERR) | (1 << USER_ABORT));

  logic                     tvalid_q;
  logic [   AXI_DATA_W-1:0] tdata_q;
  logic [   AXI_STRB_W-1:0] tkeep_q;
  logic                     tlast_q;
  logic [STREAM_USER_W-1:0] tuser_q;
  logic                     open_q;
  logic                     aborting_q;
  logic                     done_q;

  logic                     slot_free;
  logic                     load_entry;
  logic                     load_close;
  logic [  VEC_SYMBOLS-1:0] slot_valid;
  logic [   AXI_DATA_W-1:0] beat_data;
  logic [   AXI_STRB_W-1:0] beat_keep;
  logic [STREAM_USER_W-1:0] beat_user;

  assign slot_free     = !tvalid_q || m_axis_tready_i;
  assign entry_ready_o = aborting_q || slot_free;
  assign load_entry    = entry_valid_i && slot_free && !aborting_q;
  assign load_close    = aborting_q && open_q && slot_free;

  // beat from entry
  always_comb begin
    for (int s = 0; s < VEC_SYMBOLS; s++) begin
      slot_valid[s] = (32'(entry_i.nvalid) > 2 * s);
    end

    beat_data = '0;
    beat_keep = '0;
    for (int s = 0; s < VEC_SYMBOLS; s++) begin
      beat_data[64*s+:16]    = entry_i.sym[0][s].re;
      beat_data[64*s+16+:16] = entry_i.sym[0][s].im;
      beat_data[64*s+32+:16] = entry_i.sym[1][s].re;
      beat_data[64*s+48+:16] = entry_i.sym[1][s].im;
      beat_data[8*(DEC_BASE+DEC_BYTES*s)+:8] = entry_i.dec[0][s];
      beat_data[8*(DEC_BASE+DEC_BYTES*s)+8+:8] = entry_i.dec[1][s];
      beat_keep[SYM_BYTES*s+:SYM_BYTES] = {SYM_BYTES{slot_valid[s]}};
      beat_keep[DEC_BASE+DEC_BYTES*s+:DEC_BYTES] = {DEC_BYTES{slot_valid[s]}};
    end

    beat_user = '0;
    beat_user[USER_SOR] = entry_i.sor;
    beat_user[USER_EOR] = entry_i.eor;
    beat_user[USER_ERR] = entry_i.err;
    beat_user[USER_LOCK+:NUM_POL] = entry_i.lock;
    for (int p = 0; p < NUM_POL; p++) begin
      beat_user[USER_SLIP+p] = |(entry_i.slip[p] & slot_valid);
    end
  end

  // output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tvalid_q <= 1'b0;
      tkeep_q  <= '0;
      tlast_q  <= 1'b0;
      tuser_q  <= '0;
    end else if (clear_i) begin
      tvalid_q <= 1'b0;
      tkeep_q  <= '0;
      tlast_q  <= 1'b0;
      tuser_q  <= '0;
    end else if (load_entry) begin
      tvalid_q <= 1'b1;
      tkeep_q  <= beat_keep;
      tlast_q  <= entry_i.eor;
      tuser_q  <= beat_user;
    end else if (load_close) begin
      tvalid_q <= 1'b1;
      tkeep_q  <= '0;
      tlast_q  <= 1'b1;
      tuser_q  <= CLOSE_USER;
    end else if (m_axis_tready_i) begin
      tvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_entry) begin
      tdata_q <= beat_data;
    end else if (load_close) begin
      tdata_q <= '0;
    end
  end

  assign m_axis_tvalid_o = tvalid_q;
  assign m_axis_tdata_o  = tdata_q;
  assign m_axis_tkeep_o  = tkeep_q;
  assign m_axis_tlast_o  = tlast_q;
  assign m_axis_tuser_o  = tuser_q;

  // packet and abort state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q     <= 1'b0;
      aborting_q <= 1'b0;
      done_q     <= 1'b0;
    end else if (clear_i) begin
      open_q     <= 1'b0;
      aborting_q <= 1'b0;
      done_q     <= 1'b0;
    end else begin
      if (load_entry) begin
        open_q <= !entry_i.eor;
      end else if (load_close) begin
        open_q <= 1'b0;
      end

      if (start_i) begin
        aborting_q <= 1'b0;
      end else if (abort_i) begin
        aborting_q <= 1'b1;
      end

      done_q <= tvalid_q && m_axis_tready_i && tuser_q[USER_EOR];
    end
  end

  assign done_o = done_q;
  assign idle_o = !tvalid_q && !open_q;

  `VN_ASSERT_HANDSHAKE(tx, m_axis_tvalid_o && !clear_i, m_axis_tready_i, {
                       m_axis_tdata_o, m_axis_tkeep_o, m_axis_tlast_o, m_axis_tuser_o})
  `VN_ASSERT(entry_hold, entry_valid_i && !entry_ready_o && !clear_i |=> entry_valid_i && $stable
                         (entry_i))
  `VN_ASSERT(
      close_beat_empty,
      m_axis_tvalid_o && m_axis_tuser_o[USER_ABORT] |-> m_axis_tlast_o && m_axis_tkeep_o == '0)
  `VN_ASSERT(eor_is_last, m_axis_tvalid_o && m_axis_tuser_o[USER_EOR] |-> m_axis_tlast_o)
  `VN_ASSERT(one_load, !(load_entry && load_close))
  `VN_ASSERT(clear_when_idle, clear_i |-> idle_o)
  `VN_ASSERT_KNOWN(valid_known, m_axis_tvalid_o)
  `VN_ASSERT_KNOWN(control_known, {start_i, abort_i, clear_i, entry_valid_i, m_axis_tready_i})

  `VN_COVER(abort_mid_packet, load_close)
  `VN_COVER(abort_while_stalled, abort_i && m_axis_tvalid_o && !m_axis_tready_i)
  `VN_COVER(empty_last_beat, load_entry && entry_i.eor && entry_i.nvalid == '0)

endmodule
