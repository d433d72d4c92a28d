module vn_tb_source_monitor
  import vn_eq_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     rec_start_i,
    input logic     beat_valid_i,
    input logic     beat_ready_i,
    input vn_beat_t beat_i
);

  initial vn_tb_pkg::source_bound = 1;

  // bytes that entered ingest in the running record, for records cut short
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      vn_tb_pkg::source_bytes = 0;
      vn_tb_pkg::source_error = 0;
      vn_tb_pkg::source_ended = 0;
    end else begin
      if (rec_start_i) begin
        vn_tb_pkg::source_bytes = 0;
        vn_tb_pkg::source_error = 0;
        vn_tb_pkg::source_ended = 0;
      end
      if (beat_valid_i && beat_ready_i) begin
        if (vn_tb_pkg::source_ended)
          vn_tb_pkg::fail("source: beat taken by ingest after the record's last beat");
        vn_tb_pkg::source_bytes += int'(beat_i.nbytes);
        if (beat_i.err) vn_tb_pkg::source_error = 1;
        if (beat_i.last) vn_tb_pkg::source_ended = 1;
      end
    end
  end

endmodule
