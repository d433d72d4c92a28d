module tb_sin;
  import vn_eq_pkg::*;

  localparam int unsigned RECORDS = 300;
  localparam int unsigned TIMEOUT = 20_000;

  typedef byte unsigned bytes_t[$];

  typedef enum int {
    PLAN_PLAIN,
    PLAN_STOP,
    PLAN_ABORT,
    PLAN_LATE_STOP
  } plan_e;

  typedef struct {
    int unsigned length;
    int unsigned packet;
    plan_e       kind;
    int unsigned pause_beat;
  } plan_t;

  typedef struct {
    int unsigned nbytes;
    bit          last;
    bytes_t      data;
  } expect_t;

  logic     clk_i = 1'b0;
  logic     rst_ni = 1'b1;
  logic     clear = 1'b0;
  logic     start = 1'b0;
  logic     stop = 1'b0;
  logic     abort = 1'b0;
  vn_desc_t desc = '0;

  logic                    tvalid = 1'b0;
  logic                    tready;
  logic [AXI_DATA_W-1:0]   tdata = '0;
  logic [BEAT_BYTES-1:0]   tkeep = '0;
  logic                    tlast = 1'b0;
  logic                    beat_valid;
  vn_beat_t                beat;
  logic                    beat_ready = 1'b0;
  logic                    len_err;
  logic                    idle;
  logic                    abort_seen = 1'b0;

  always #1 clk_i = ~clk_i;

  vn_sin dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .start_i        (start),
      .desc_i         (desc),
      .stop_i         (stop),
      .abort_i        (abort),
      .s_axis_tvalid_i(tvalid),
      .s_axis_tready_o(tready),
      .s_axis_tdata_i (tdata),
      .s_axis_tkeep_i (tkeep),
      .s_axis_tlast_i (tlast),
      .beat_valid_o   (beat_valid),
      .beat_o         (beat),
      .beat_ready_i   (beat_ready),
      .len_err_o      (len_err),
      .idle_o         (idle)
  );

  plan_t plans[RECORDS];
  bytes_t packets[RECORDS];
  expect_t expects[RECORDS][$];
  bit len_expected[RECORDS];

  int errors = 0;
  int current = -1;
  bit record_done = 1'b0;
  bit stop_sent = 1'b0;
  bit aborted = 1'b0;
  int paused = -1;
  int released = -1;
  int len_count = 0;
  int beats_seen = 0;
  int stops = 0;
  int aborts = 0;
  int len_errors = 0;

  function automatic void error(string message);
    errors++;
    $error("%s", message);
  endfunction

  function automatic int unsigned random_below(int unsigned n);
    return $urandom_range(n - 1, 0);
  endfunction

  function automatic int unsigned packet_beats(int unsigned size);
    return (size + BEAT_BYTES - 1) / BEAT_BYTES;
  endfunction

  // framing of one packet against its descriptor length
  function automatic int unsigned frame(int k);
    int unsigned remaining = plans[k].length;
    int unsigned beats = packet_beats(plans[k].packet);
    expects[k].delete();
    for (int unsigned b = 0; b < beats; b++) begin
      bit tlast_beat = b == beats - 1;
      int unsigned size = tlast_beat ? plans[k].packet - BEAT_BYTES * b : BEAT_BYTES;
      int unsigned pass = size < remaining ? size : remaining;
      expect_t e;
      e.data.delete();
      e.nbytes = pass;
      for (int unsigned i = 0; i < pass; i++) e.data.push_back(packets[k][BEAT_BYTES*b+i]);
      remaining -= pass;
      e.last = tlast_beat || remaining == 0;
      expects[k].push_back(e);
      if (e.last) begin
        len_expected[k] = !(tlast_beat && size == pass + remaining);
        return b + 1;
      end
    end
    return beats;
  endfunction

  function automatic void make_plans();
    for (int k = 0; k < RECORDS; k++) begin
      int unsigned choice = random_below(100);
      int unsigned ending;
      plan_t p;
      p.length = random_below(2) == 0 ? BEAT_BYTES * (1 + random_below(12)) : 1 + random_below(900);
      if (choice < 40) p.packet = p.length;
      else if (choice < 55) p.packet = p.length == 1 ? 1 : 1 + random_below(p.length - 1);
      else if (choice < 70 && p.length % BEAT_BYTES != 0)
        p.packet = p.length + 1 + random_below(BEAT_BYTES - p.length % BEAT_BYTES);
      else p.packet = p.length + 1 + random_below(300);
      plans[k] = p;
      packets[k].delete();
      for (int unsigned i = 0; i < p.packet; i++) packets[k].push_back(byte'($urandom));
      ending = frame(k);

      choice = random_below(100);
      plans[k].kind = PLAN_PLAIN;
      plans[k].pause_beat = 0;
      if (ending >= 2 && choice < 12) plans[k].kind = PLAN_STOP;
      else if (ending >= 2 && choice < 22) plans[k].kind = PLAN_ABORT;
      else if (choice < 32) plans[k].kind = PLAN_LATE_STOP;
      if (plans[k].kind inside {PLAN_STOP, PLAN_ABORT})
        plans[k].pause_beat = 1 + random_below(ending - 1);
    end
  endfunction

  // capture source: packets in order, paused where a stop or an abort is planned
  task automatic source();
    for (int k = 0; k < RECORDS; k++) begin
      int unsigned beats = packet_beats(plans[k].packet);
      for (int unsigned b = 0; b < beats; b++) begin
        bit tlast_beat = b == beats - 1;
        int unsigned size = tlast_beat ? plans[k].packet - BEAT_BYTES * b : BEAT_BYTES;
        if (plans[k].kind inside {PLAN_STOP, PLAN_ABORT} && b == plans[k].pause_beat) begin
          paused = k;
          wait (released == k);
        end
        repeat (random_below(4) == 0 ? 1 + random_below(5) : 0) @(posedge clk_i);
        tvalid <= 1'b1;
        tlast  <= tlast_beat;
        tkeep  <= tlast_beat ? BEAT_BYTES'((65'(1) << size) - 1) : BEAT_BYTES'({$urandom, $urandom});
        for (int unsigned i = 0; i < BEAT_BYTES; i++)
          tdata[8*i+:8] <= i < size ? packets[k][BEAT_BYTES*b+i] : 8'($urandom);
        @(posedge clk_i);
        while (!tready) @(posedge clk_i);
        tvalid <= 1'b0;
      end
    end
  endtask

  // beats to ingest, each checked against the current record
  always @(posedge clk_i) begin
    beat_ready <= random_below(4) != 0;
    if (rst_ni && len_err) len_count++;
    if (rst_ni && beat_valid && beat_ready) begin
      beats_seen++;
      if (current < 0 || record_done || aborted) begin
        error($sformatf("beat taken outside a record's input (record %0d)", current));
      end else if (beat.err) begin
        if (!stop_sent)
          error($sformatf("record %0d: error beat without a stop", current));
        if (!beat.last || beat.nbytes != 0)
          error($sformatf("record %0d: error beat with last %0b and %0d bytes", current,
                          beat.last, beat.nbytes));
        record_done = 1'b1;
      end else if (expects[current].size() == 0) begin
        error($sformatf("record %0d: beat beyond the end of the record", current));
      end else begin
        expect_t e;
        e = expects[current].pop_front();
        if (beat.nbytes != e.nbytes || beat.last != e.last)
          error($sformatf("record %0d: beat with %0d bytes and last %0b, expected %0d and %0b",
                          current, beat.nbytes, beat.last, e.nbytes, e.last));
        for (int unsigned i = 0; i < e.nbytes && i < BEAT_BYTES; i++)
          if (beat.data[8*i+:8] != e.data[i])
            error($sformatf("record %0d: byte %0d is 0x%02h, expected 0x%02h", current, i,
                            beat.data[8*i+:8], e.data[i]));
        if (beat.last) begin
          if (stop_sent) error($sformatf("record %0d: input ended normally after a stop", current));
          record_done = 1'b1;
        end
      end
    end
  end

  // no TREADY during reset or an abort, and nothing offered while idle
  always @(posedge clk_i) begin
    abort_seen <= abort;
    if (!rst_ni && tready) error("TREADY high during reset");
    if (rst_ni && abort && abort_seen && tready) error("TREADY high during an abort");
    if (rst_ni && abort && abort_seen && beat_valid) error("beat offered during an abort");
    if (rst_ni && idle && beat_valid) error("beat offered while idle");
  end

  task automatic wait_for(ref bit flag, input string what);
    int unsigned cycles = 0;
    while (!flag) begin
      @(posedge clk_i);
      if (++cycles > TIMEOUT) begin
        error($sformatf("record %0d: timed out waiting for %s", current, what));
        break;
      end
    end
  endtask

  task automatic check_len_err();
    if (current >= 0 && plans[current].kind inside {PLAN_PLAIN, PLAN_LATE_STOP}) begin
      if (len_count != int'(len_expected[current]))
        error($sformatf("record %0d: %0d len_err pulses, expected %0d", current, len_count,
                        len_expected[current]));
      len_errors += len_count;
    end
  endtask

  // sequencer: one record at a time, with stops and aborts at planned beats
  task automatic sequencer();
    for (int k = 0; k < RECORDS; k++) begin
      repeat (2 + random_below(10)) @(posedge clk_i);
      check_len_err();
      len_count = 0;
      current = k;
      record_done = 1'b0;
      stop_sent = 1'b0;
      aborted = 1'b0;
      desc <= '0;
      desc.length <= REC_LEN_W'(plans[k].length);
      desc.src_addr <= AXI_ADDR_W'({$urandom, $urandom});
      start <= 1'b1;
      @(posedge clk_i);
      start <= 1'b0;

      case (plans[k].kind)
        PLAN_STOP: begin
          while (paused != k) @(posedge clk_i);
          repeat (3) @(posedge clk_i);
          stop <= 1'b1;
          stop_sent = 1'b1;
          stops++;
          @(posedge clk_i);
          stop <= 1'b0;
          wait_for(record_done, "the error beat");
          released = k;
        end
        PLAN_ABORT: begin
          int unsigned cycles = 0;
          while (paused != k) @(posedge clk_i);
          repeat (random_below(4)) @(posedge clk_i);
          abort <= 1'b1;
          repeat (2) @(posedge clk_i);
          aborted = 1'b1;
          aborts++;
          repeat (2) @(posedge clk_i);
          while (!idle) begin
            @(posedge clk_i);
            if (++cycles > TIMEOUT) begin
              error($sformatf("record %0d: never idle under abort", k));
              break;
            end
          end
          clear <= 1'b1;
          @(posedge clk_i);
          clear <= 1'b0;
          abort <= 1'b0;
          record_done = 1'b1;
          released = k;
        end
        default: begin
          wait_for(record_done, "the last beat");
          if (expects[k].size() != 0)
            error($sformatf("record %0d: %0d beats missing", k, expects[k].size()));
        end
      endcase

      if (plans[k].kind == PLAN_LATE_STOP) begin
        repeat (random_below(3)) @(posedge clk_i);
        stop <= 1'b1;
        @(posedge clk_i);
        stop <= 1'b0;
      end
    end
    repeat (40) @(posedge clk_i);
    check_len_err();
  endtask

  // a stalled handshake ends the run
  initial begin
    repeat (RECORDS * 2000) @(posedge clk_i);
    $fatal(1, "FAIL tb_sin: watchdog at record %0d of %0d", current, RECORDS);
  end

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    make_plans();
    #0.5 rst_ni <= 1'b0;
    repeat (10) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (2) @(posedge clk_i);
    fork
      source();
    join_none
    sequencer();
    $display("records %0d, beats %0d, stops %0d, aborts %0d, length errors %0d", RECORDS,
             beats_seen, stops, aborts, len_errors);
    if (errors != 0) $fatal(1, "FAIL tb_sin: %0d errors", errors);
    $display("PASS tb_sin");
    $finish;
  end

endmodule
