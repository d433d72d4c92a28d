`include "vn_assert.svh"

module vn_adapt_cal_sched
  import vn_eq_pkg::*;
  import vn_adapt_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic clear_i,
    input logic init_i,

    // handover vector of the record, before which stage 1 never starts
    input logic [VIDX_W-1:0] handover_i,

    // imbalance blocks of the run: at the entry, then as stored
    input logic       skip_iq_i,
    input logic [3:0] iq_log2_i,
    input logic [3:0] iq_blocks_i,

    // mimo input vector and the last vector of the tone run
    input logic              rs_valid_i,
    input logic [VIDX_W-1:0] rs_idx_i,
    input logic              run_end_i,

    // mimo output data vector
    input logic              bf_data_i,
    input logic [VIDX_W-1:0] bf_idx_i,

    // alias restart from vector w on
    input logic              alias_i,
    input logic [VIDX_W-1:0] alias_vidx_i,

    // skew read and nudge of the imbalance unit
    input logic read_i,
    input logic nudge_valid_i,

    // first-stage loads
    output logic load_valid_o,
    output logic load_skew_o,

    // mimo output vector in an imbalance block
    output logic iq_valid_o,
    output logic iq_first_o,
    output logic iq_last_o,

    // the nudge of the latest imbalance block is still to come
    output logic iq_result_o,

    // the skew is being read
    output logic reading_o,

    // end of stage 0 for the sequencer
    output logic              end_valid_o,
    output logic [VIDX_W-1:0] end_vidx_o
);

  localparam int unsigned LOAD_GAP = 32;
  localparam int unsigned RUN_COUNT_W = 13;

  logic                   load_pend_q;
  logic [     VIDX_W-1:0] load_vidx_q;
  logic                   load_skew_q;
  logic                   iq_wait_q;
  logic                   iq_active_q;
  logic [     VIDX_W-1:0] iq_start_q;
  logic [RUN_COUNT_W-1:0] iq_count_q;
  logic [            3:0] iq_block_q;
  logic                   iq_result_q;
  logic                   reading_q;
  logic                   iq_begin;
  logic                   iq_in;
  logic [RUN_COUNT_W-1:0] iq_count;
  logic                   iq_first;
  logic                   iq_last;
  logic                   iq_final;

  assign iq_begin = bf_data_i && iq_wait_q && bf_idx_i == iq_start_q;
  assign iq_in    = bf_data_i && (iq_active_q || iq_begin) && !init_i;
  assign iq_count = iq_begin ? '0 : iq_count_q;
  assign iq_first = iq_count == '0;
  assign iq_last  = iq_count == (RUN_COUNT_W'(1) << iq_log2_i) - 1'b1;
  assign iq_final = iq_last && iq_block_q == iq_blocks_i - 1'b1;

  assign load_valid_o = rs_valid_i && load_pend_q && rs_idx_i == load_vidx_q && !init_i;

  // An alias restart lies after the handover, so the blind start of its run is its last load.
  function automatic logic [VIDX_W-1:0] blind_start(logic [VIDX_W-1:0] last_load,
                                                    logic [VIDX_W-1:0] handover);
    return last_load > handover ? last_load : handover;
  endfunction

  // the skew load after the tone run, then one after each imbalance block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_pend_q <= 1'b0;
      load_vidx_q <= '0;
      load_skew_q <= 1'b0;
      iq_wait_q   <= 1'b0;
      iq_active_q <= 1'b0;
      iq_start_q  <= '0;
      iq_count_q  <= '0;
      iq_block_q  <= '0;
      iq_result_q <= 1'b0;
      reading_q   <= 1'b0;
      end_valid_o <= 1'b0;
      end_vidx_o  <= '0;
    end else if (clear_i) begin
      load_pend_q <= 1'b0;
      load_skew_q <= 1'b0;
      iq_wait_q   <= 1'b0;
      iq_active_q <= 1'b0;
      iq_result_q <= 1'b0;
      reading_q   <= 1'b0;
      end_valid_o <= 1'b0;
    end else begin
      end_valid_o <= 1'b0;

      if (read_i || init_i) reading_q <= 1'b0;
      else if (run_end_i) reading_q <= 1'b1;

      if (init_i) begin
        load_pend_q <= 1'b0;
        iq_wait_q   <= 1'b0;
        iq_active_q <= 1'b0;
        iq_result_q <= 1'b0;
      end else begin
        if (load_valid_o) load_pend_q <= 1'b0;

        if (run_end_i) begin
          load_pend_q <= 1'b1;
          load_vidx_q <= rs_idx_i + VIDX_W'(LOAD_GAP + 1);
          load_skew_q <= 1'b1;
          if (skip_iq_i) begin
            end_valid_o <= 1'b1;
            end_vidx_o  <= blind_start(rs_idx_i + VIDX_W'(LOAD_GAP), handover_i);
          end else begin
            iq_wait_q  <= 1'b1;
            iq_start_q <= rs_idx_i + VIDX_W'(LOAD_GAP);
            iq_block_q <= '0;
          end
        end

        if (iq_in) begin
          iq_wait_q   <= 1'b0;
          iq_active_q <= !iq_last;
          iq_count_q  <= iq_last ? '0 : iq_count + 1'b1;
          if (iq_last) begin
            iq_block_q  <= iq_block_q + 1'b1;
            iq_result_q <= 1'b1;
            load_pend_q <= 1'b1;
            load_vidx_q <= bf_idx_i + VIDX_W'(LOAD_GAP + 1);
            load_skew_q <= 1'b0;
            if (iq_final) begin
              end_valid_o <= 1'b1;
              end_vidx_o  <= blind_start(bf_idx_i + VIDX_W'(LOAD_GAP), handover_i);
            end else begin
              iq_wait_q  <= 1'b1;
              iq_start_q <= bf_idx_i + VIDX_W'(LOAD_GAP);
            end
          end
        end

        if (alias_i && iq_blocks_i != '0) begin
          iq_wait_q  <= 1'b1;
          iq_start_q <= alias_vidx_i;
          iq_block_q <= '0;
        end
      end

      if (nudge_valid_i) iq_result_q <= 1'b0;
    end
  end

  assign load_skew_o = load_skew_q;
  assign iq_valid_o  = iq_in;
  assign iq_first_o  = iq_in && iq_first;
  assign iq_last_o   = iq_in && iq_last;
  assign iq_result_o = iq_result_q;
  assign reading_o   = reading_q;

  `VN_ASSERT(cal_load_ahead, run_end_i |-> !load_pend_q)
  `VN_ASSERT(cal_iq_load_ahead, iq_in && iq_last |-> !load_pend_q)
  `VN_ASSERT(cal_alias_idle, alias_i |-> !load_pend_q && !iq_active_q && !iq_wait_q)
  `VN_ASSERT(cal_alias_after_handover, alias_i |-> alias_vidx_i > handover_i)

endmodule
