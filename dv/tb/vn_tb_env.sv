package vn_tb_env_pkg;

  import vn_eq_pkg::*;
  import vn_tb_pkg::*;

  typedef logic [AXIL_ADDR_W-1:0] addr_t;
  typedef logic [AXIL_DATA_W-1:0] word_t;

  // register map
  localparam addr_t REG_ID = 20'h00000;
  localparam addr_t REG_CTRL = 20'h00004;
  localparam addr_t REG_STATUS = 20'h00008;
  localparam addr_t REG_BLOCK_LOG2 = 20'h0000C;
  localparam addr_t REG_INT_STATUS = 20'h00010;
  localparam addr_t REG_INT_ENABLE = 20'h00014;
  localparam addr_t REG_COMMIT_STATUS = 20'h00020;
  localparam addr_t REG_COMMIT_VIDX = 20'h00024;
  localparam addr_t REG_REC_STATUS = 20'h00028;
  localparam addr_t REG_REC_COUNT = 20'h0002C;
  localparam addr_t REG_PUSH_STATUS = 20'h00030;
  localparam addr_t REG_DESC = 20'h00100;
  localparam addr_t REG_DESC_LENGTH = 20'h00108;
  localparam addr_t REG_DESC_FLAGS = 20'h0011C;
  localparam addr_t REG_DESC_PUSH = 20'h00120;
  localparam addr_t REG_REC = 20'h00200;
  localparam addr_t REG_REC_RATIO = 20'h00200;
  localparam addr_t REG_REC_FORMAT = 20'h00204;
  localparam addr_t REG_BLK_SHADOW = 20'h00300;
  localparam addr_t REG_BLK_PENDING = 20'h00340;
  localparam addr_t REG_BLK_ACTIVE = 20'h00380;
  localparam addr_t REG_EST = 20'h00400;
  localparam addr_t REG_BER_X = 20'h00500;
  localparam addr_t REG_BER_Y = 20'h00540;
  localparam addr_t REG_MIMO_COEF = 20'h01000;
  localparam addr_t REG_BFLY_COEF = 20'h02000;

  localparam int BLK_WORDS = 25;
  localparam int BLK_BANK_WORDS = 16;
  localparam addr_t BLK_BANK2_OFFSET = 20'h00400;
  localparam word_t BLK_RESET[BLK_WORDS] = '{
      32'h0,
      32'h0,
      32'h0000_1F0F,
      32'h0008_0101,
      32'h0,
      32'h0000_2102,
      32'h0000_0100,
      32'h0402_0702,
      32'h00A0_003C,
      32'h0,
      32'h0,
      32'h0,
      32'h0805_2507,
      32'h0,
      32'h000C_0000,
      32'h0403_0707,
      32'h0,
      32'h0044_4688,
      32'h028F_5C29,
      32'h0000_00C8,
      32'h260C_0406,
      32'h8000_8000,
      32'h0818_72A0,
      32'h0667_0033,
      32'h0000_6000
  };
  localparam word_t BLK_MASK[BLK_WORDS] = '{
      32'h001F_1F01,
      32'h0000_FFFF,
      32'h0001_1F0F,
      32'h000F_1F03,
      32'hFFFF_FFFF,
      32'h0000_7F03,
      32'h0000_FF37,
      32'h1F1F_1F1F,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'h0000_0033,
      32'h0000_FFFF,
      32'h0F0F_3F1F,
      32'hFFFF_FFFF,
      32'h00FF_FFFF,
      32'h1F1F_1F1F,
      32'hFFFF_FFFF,
      32'h00FF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'h3F0F_0F0F,
      32'h801F_FFFF,
      32'hFF7F_FFF3,
      32'hFFFF_00FF,
      32'h0000_FFFF
  };

  // address of block-class word i in the copy that starts at base
  function automatic addr_t blk_addr(addr_t base, int i);
    return i < BLK_BANK_WORDS ? base + addr_t'(4 * i) : base + BLK_BANK2_OFFSET + addr_t'(4 * (i - BLK_BANK_WORDS));
  endfunction

  // STATUS bits
  localparam int ST_RUNNING = 0;
  localparam int ST_SRST_BUSY = 1;
  localparam int ST_HALTED = 2;
  localparam int ST_COMMIT_BUSY = 3;
  localparam int ST_COMMIT_LAUNCHED = 4;
  localparam int ST_QUEUE_EMPTY = 13;

  // interrupt bits
  localparam int IRQ_REC_DONE = 0;
  localparam int IRQ_QUEUE_EMPTY = 1;
  localparam int IRQ_RD_ERR = 2;
  localparam int IRQ_WR_ERR = 3;
  localparam int IRQ_LEN_ERR = 4;
  localparam int IRQ_QUEUE_OVERFLOW = 5;
  localparam int IRQ_DESC_REJECT = 6;
  localparam int IRQ_COMMIT_DONE = 7;
  localparam int IRQ_COMMIT_REJECT = 8;
  localparam int IRQ_COMMIT_ABORT = 9;
  localparam int IRQ_SRST_DONE = 10;
  localparam word_t IRQ_ALL = 32'h0000_07FF;

  typedef enum int {
    CMD_WRITE,
    CMD_COMMIT,
    CMD_COMMIT_REJECT,
    CMD_WAIT_RUNNING,
    CMD_WAIT_DONE
  } cmd_e;

  typedef struct {
    cmd_e  kind;
    addr_t addr;
    word_t data;
  } cmd_t;

  typedef struct {
    int unsigned     index;
    string           file;
    int unsigned     length;
    longint unsigned src;
    longint unsigned sym;
    longint unsigned dec;
    cmd_t            cmds[$];
  } record_t;

  // what the testbench expects of a record and what it saw
  typedef struct {
    int unsigned     length;
    int unsigned     input_bytes;
    bit              input_error;
    bit              cut;
    bit              from_source;
    longint unsigned written_before;
    int unsigned     symbols;
    longint unsigned digest;
    word_t           ratio;
    word_t           format;
    bit              irq_on_done;
    bit              timing_closed;
    word_t           rec_status;
    longint          commit_vidx[$];
    int unsigned     stream_length;
  } expect_t;

  // where a record's input is held until its first commit has been requested
  typedef enum int {
    HOLD_NONE,
    HOLD_FROM_PUSH,
    HOLD_FROM_RUNNING
  } hold_e;

  typedef struct {
    bit          back_to_back;
    bit          skip_commits;
    bit          host_noise;
    int unsigned first;
    int unsigned last;
    hold_e       hold;
  } run_opts_t;

  class vn_tb_env;
    virtual vn_tb_sys_if sys;
    bit stream_build;
    string test_name;
    string case_dir;
    string out_dir;
    longint unsigned seed;
    vn_rng rng;
    vn_host_bfm host;
    vn_mem_slave mem;
    vn_stream_source src;
    vn_stream_sink snk;

    // watchdog
    longint unsigned cycle = 0;
    longint unsigned max_cycles = 20_000_000;
    int unsigned watchdog_limit = 50_000;
    bit armed = 0;
    // queued records share the write counter, so only the queue total is checked
    bit queued = 0;
    local longint unsigned progress_mark = 0;
    local longint unsigned progress_cycle = 0;

    // record bookkeeping
    record_t records[$];
    expect_t expects[int];
    word_t shadow[addr_t];
    word_t rec_count = 0;
    int unsigned sink_position = 0;
    int unsigned pending = 0;
    int unsigned records_checked = 0;
    // records after the last one finished that completed before its INT_STATUS clear, so their
    // REC_DONE may have been taken by that clear
    int unsigned done_hidden = 0;

    // error injection, by record index
    int unsigned rd_err_beat[int];
    logic [1:0] rd_err_resp[int];
    int unsigned wr_err_beat[int];
    int unsigned stream_bytes[int];

    function new(virtual vn_tb_sys_if sys, bit stream_build, vn_host_bfm host, vn_mem_slave mem,
                 vn_stream_source src, vn_stream_sink snk);
      this.sys = sys;
      this.stream_build = stream_build;
      this.host = host;
      this.mem = mem;
      this.src = src;
      this.snk = snk;
      if (!$value$plusargs("TEST=%s", test_name)) test_name = "reg_access";
      if (!$value$plusargs("CASE_DIR=%s", case_dir)) case_dir = "";
      if (!$value$plusargs("OUT_DIR=%s", out_dir)) out_dir = case_dir;
      if (!$value$plusargs("SEED=%d", seed)) seed = 1;
      void'($value$plusargs("WATCHDOG=%d", watchdog_limit));
      void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
      rng = new(seed);
    endfunction


    // data moved on the record buses; host polling does not count
    function automatic longint unsigned data_moved();
      longint unsigned moved = 0;
      if (mem != null) moved += longint'(mem.rd_beats) + longint'(mem.wr_beats);
      if (src != null) moved += longint'(src.beats_sent);
      if (snk != null) moved += longint'(snk.beats.size());
      return moved;
    endfunction

    task automatic watchdog();
      forever begin
        longint unsigned moved;
        @(posedge sys.clk_i);
        cycle++;
        moved = data_moved();
        if (!armed || moved != progress_mark) progress_cycle = cycle;
        progress_mark = moved;
        if (cycle - progress_cycle > longint'(watchdog_limit)) begin
          fail($sformatf(
               "watchdog: no data moved for %0d cycles while a record was due", watchdog_limit));
          $finish;
        end
        if (cycle > max_cycles) begin
          fail($sformatf("watchdog: test ran past %0d cycles", max_cycles));
          $finish;
        end
      end
    endtask

    task automatic clocks(int unsigned n);
      repeat (n) @(posedge sys.clk_i);
    endtask

    task automatic hw_reset(int unsigned hold = 8);
      sys.rst_ni <= 1'b0;
      clocks(hold);
      sys.rst_ni <= 1'b1;
    endtask

    // register helpers
    task automatic rd(addr_t addr, output word_t data);
      host.rd(addr, data);
    endtask

    task automatic wr(addr_t addr, word_t data);
      host.wr(addr, data);
      shadow[addr] = data;
    endtask

    task automatic expect_reg(addr_t addr, word_t value, word_t mask, string what);
      host.rd_expect(addr, value, mask, what);
    endtask

    task automatic poll(addr_t addr, word_t mask, word_t value, string what,
                        int unsigned limit = 4_000_000, int unsigned gap = 16);
      word_t data;
      longint unsigned start = cycle;
      forever begin
        host.rd(addr, data);
        if ((data & mask) == value) break;
        if (cycle - start > longint'(limit)) begin
          fail($sformatf(
               "%s: 0x%05h stayed 0x%08h (mask 0x%08h, want 0x%08h) for %0d cycles",
               what,
               addr,
               data,
               mask,
               value,
               limit
               ));
          break;
        end
        clocks(gap);
      end
    endtask

    // irq_o follows INT_STATUS in the next cycle
    task automatic expect_irq(bit level, string what);
      clocks(2);
      if (sys.irq_o !== level)
        fail($sformatf("%s: irq_o is %b, expected %b", what, sys.irq_o, level));
    endtask

    task automatic clear_interrupts(word_t bits);
      host.wr(REG_INT_STATUS, bits);
    endtask

    // case script
    function automatic bit load_script(string dir);
      int fd = $fopen({dir, "/setup.txt"}, "r");
      string line;
      record_t current;
      bit have = 0;
      records.delete();
      if (fd == 0) begin
        fail($sformatf("case: cannot open %s/setup.txt", dir));
        return 0;
      end
      while ($fgets(
          line, fd
      ) != 0) begin
        string word;
        cmd_t  cmd;
        if ($sscanf(line, "%s", word) != 1) continue;
        if (word == "record") begin
          string file;
          int unsigned index;
          int unsigned length;
          longint unsigned src_addr;
          longint unsigned sym_addr;
          longint unsigned dec_addr;
          if (have) records.push_back(current);
          if ($sscanf(
                  line,
                  "record %d %s %d %h %h %h",
                  index,
                  file,
                  length,
                  src_addr,
                  sym_addr,
                  dec_addr
              ) != 6)
            fail($sformatf("case: bad line '%s'", line));
          current.index = index;
          current.file = file;
          current.length = length;
          current.src = src_addr;
          current.sym = sym_addr;
          current.dec = dec_addr;
          current.cmds.delete();
          have = 1;
          continue;
        end
        if (word == "write") begin
          cmd.kind = CMD_WRITE;
          if ($sscanf(line, "write %h %h", cmd.addr, cmd.data) != 2)
            fail($sformatf("case: bad line '%s'", line));
        end else if (word == "commit") begin
          cmd.kind = CMD_COMMIT;
        end else if (word == "commit_reject") begin
          cmd.kind = CMD_COMMIT_REJECT;
          if ($sscanf(line, "commit_reject %h", cmd.data) != 1)
            fail($sformatf("case: bad line '%s'", line));
        end else if (word == "wait_running") begin
          cmd.kind = CMD_WAIT_RUNNING;
        end else if (word == "wait_done") begin
          cmd.kind = CMD_WAIT_DONE;
        end else begin
          fail($sformatf("case: unknown command '%s'", word));
          continue;
        end
        current.cmds.push_back(cmd);
      end
      if (have) records.push_back(current);
      $fclose(fd);
      if (records.size() == 0) fail($sformatf("case: no record in %s/setup.txt", dir));
      return records.size() > 0;
    endfunction

    // record data into the memory or the capture source
    task automatic stage_record(int unsigned k, string dir);
      record_t r = records[k];
      expect_t e;
      e.length = r.length;
      e.input_bytes = r.length;
      e.input_error = 0;
      e.cut = 0;
      e.from_source = 0;
      e.rec_status = 0;
      e.irq_on_done = 1;
      e.stream_length = r.length;
      e.written_before = mem != null ? mem.bytes_written : 0;
      if (stream_build) begin
        bytes_t data;
        if (!read_file({dir, "/record_", $sformatf("%0d", r.index), ".bin"}, data))
          fail($sformatf("case: cannot read record %0d", r.index));
        if (stream_bytes.exists(k)) begin
          int unsigned size = stream_bytes[k];
          while (data.size() > size) void'(data.pop_back());
          while (data.size() < size) data.push_back(byte'(rng.below(256)));
          e.stream_length = size;
          if (size != r.length) e.rec_status[2] = 1'b1;
          if (size < r.length) begin
            e.input_bytes = size;
            e.cut = 1;
          end
        end
        src.send(data, r.index);
      end else begin
        int fd = $fopen({dir, "/", r.file}, "r");
        longint unsigned index = r.src >> 6;
        beat_t beat;
        if (fd == 0) begin
          fail($sformatf("case: cannot read %s/%s", dir, r.file));
        end else begin
          while ($fscanf(fd, "%h", beat) == 1) mem.mem[index++] = beat;
          $fclose(fd);
        end
        if (rd_err_beat.exists(k)) begin
          int unsigned number = rd_err_beat[k];
          mem.rd_err_at[r.src+64*number] = rd_err_resp[k];
          e.input_bytes = 64 * number < r.length ? 64 * number : r.length;
          e.input_error = 1;
          e.cut = 1;
          e.rec_status[0] = 1'b1;
        end
        if (wr_err_beat.exists(k)) begin
          mem.wr_err_at[r.sym+64*wr_err_beat[k]] = RESP_SLVERR;
          e.rec_status[1] = 1'b1;
          e.from_source = 1;
        end
      end
      expects[k] = e;
    endtask

    task automatic commit(bit in_record, int unsigned k);
      host.wr(REG_CTRL, 32'h1);
      commit_done(in_record, k);
    endtask

    // record input stopped or released
    function automatic void hold_input(bit on);
      if (mem != null) mem.r_pause = on;
      if (src != null) src.hold = on;
    endfunction

    // held from the push, no vector can have been issued, so the marker must land on vector 0
    task automatic commit_held(int unsigned k, bit from_push);
      host.wr(REG_CTRL, 32'h1);
      if (from_push)
        expect_reg(REG_STATUS, 32'h1 << ST_COMMIT_BUSY,
                   (32'h1 << ST_COMMIT_BUSY) | (32'h1 << ST_COMMIT_LAUNCHED),
                   $sformatf("record %0d: commit waiting for its marker before the first vector", k));
      hold_input(0);
      commit_done(1, k);
      if (from_push && expects[k].commit_vidx.size() > 0 && expects[k].commit_vidx[$] != 0)
        fail($sformatf("record %0d: commit requested before the first vector placed on vector %0d", k,
                       expects[k].commit_vidx[$]));
    endtask

    task automatic commit_done(bit in_record, int unsigned k);
      word_t status;
      word_t vidx;
      poll(REG_STATUS, 32'h1 << ST_COMMIT_BUSY, 0, "commit busy", 2_000_000, 4);
      rd(REG_INT_STATUS, status);
      if (status[IRQ_COMMIT_REJECT]) begin
        word_t causes;
        rd(REG_COMMIT_STATUS, causes);
        fail($sformatf("record %0d: commit rejected, COMMIT_STATUS 0x%08h", k, causes));
      end
      if (!status[IRQ_COMMIT_DONE]) fail($sformatf("record %0d: COMMIT_DONE not set", k));
      clear_interrupts((32'h1 << IRQ_COMMIT_DONE) | (32'h1 << IRQ_COMMIT_REJECT));
      if (in_record) begin
        rd(REG_COMMIT_VIDX, vidx);
        expects[k].commit_vidx.push_back(longint'(vidx));
        $display("record %0d: commit at vector %0d", k, vidx);
      end
    endtask

    // a commit that must be refused with exactly the given COMMIT_STATUS causes
    task automatic commit_reject(int unsigned k, word_t causes);
      word_t status;
      word_t seen;
      host.wr(REG_CTRL, 32'h1);
      poll(REG_STATUS, 32'h1 << ST_COMMIT_BUSY, 0, "commit busy", 2_000_000, 4);
      rd(REG_INT_STATUS, status);
      if (!status[IRQ_COMMIT_REJECT])
        fail($sformatf("record %0d: commit not rejected (INT_STATUS 0x%08h)", k, status));
      if (status[IRQ_COMMIT_DONE])
        fail($sformatf("record %0d: COMMIT_DONE set by a commit that must be rejected", k));
      rd(REG_COMMIT_STATUS, seen);
      if ((seen & 32'h0001_FF00) != causes)
        fail($sformatf("record %0d: COMMIT_STATUS 0x%08h, causes 0x%08h expected", k, seen, causes));
      clear_interrupts((32'h1 << IRQ_COMMIT_DONE) | (32'h1 << IRQ_COMMIT_REJECT));
      $display("record %0d: commit rejected, COMMIT_STATUS 0x%08h", k, seen);
    endtask

    function automatic longint unsigned output_beats();
      return mem != null ? longint'(mem.wr_beats) : longint'(snk.beats.size());
    endfunction

    // running with results leaving, so that a commit lands inside the record
    task automatic wait_running(int unsigned k);
      word_t status;
      word_t count;
      longint unsigned start = cycle;
      longint unsigned beats = output_beats();
      forever begin
        rd(REG_STATUS, status);
        rd(REG_REC_COUNT, count);
        if (count != rec_count) break;
        if (status[ST_RUNNING] && output_beats() > beats + 2) break;
        if (cycle - start > 1_000_000) begin
          fail($sformatf("record %0d: never seen running", k));
          break;
        end
      end
    endtask

    // the commands of one record up to its push and any commit inside it
    task automatic start_record(int unsigned k, string dir, run_opts_t opt);
      bit in_record = 0;
      bit held = opt.hold == HOLD_FROM_PUSH;
      if (held) hold_input(1);
      stage_record(k, dir);
      foreach (records[k].cmds[i]) begin
        cmd_t cmd = records[k].cmds[i];
        case (cmd.kind)
          CMD_WRITE: begin
            if (cmd.addr == REG_DESC_PUSH) begin
              expects[k].ratio = shadow.exists(REG_REC_RATIO) ? shadow[REG_REC_RATIO] :
                  32'h1000_0000;
              expects[k].format = shadow.exists(REG_REC_FORMAT) ? shadow[REG_REC_FORMAT] : 32'h80;
              expects[k].irq_on_done = shadow.exists(REG_DESC_FLAGS) ? shadow[REG_DESC_FLAGS][4] :
                  0;
              expects[k].timing_closed = shadow.exists(REG_BLK_SHADOW) && shadow[REG_BLK_SHADOW][0];
              armed = 1;
              pending++;
            end
            wr(cmd.addr, cmd.data);
          end
          CMD_COMMIT: begin
            if (shadow.exists(REG_BLK_SHADOW) && shadow[REG_BLK_SHADOW][0])
              expects[k].timing_closed = 1;
            if (!opt.skip_commits && !(opt.back_to_back && k != opt.first && !in_record)) begin
              if (held && in_record) begin
                commit_held(k, opt.hold == HOLD_FROM_PUSH);
                held = 0;
              end else begin
                commit(in_record, k);
              end
            end
            if (opt.back_to_back && in_record)
              fail("case: a commit inside a record cannot run queued");
          end
          CMD_COMMIT_REJECT: begin
            if (opt.skip_commits || opt.back_to_back)
              fail("case: a rejected commit needs the commands run in order");
            else
              commit_reject(k, cmd.data);
          end
          CMD_WAIT_RUNNING: begin
            if (opt.hold == HOLD_FROM_PUSH)
              poll(REG_STATUS, 32'h1 << ST_RUNNING, 32'h1 << ST_RUNNING,
                   $sformatf("record %0d start with its input held", k), 100_000, 4);
            else
              wait_running(k);
            if (opt.hold == HOLD_FROM_RUNNING && !in_record) begin
              hold_input(1);
              held = 1;
            end
            in_record = 1;
          end
          default: ;
        endcase
      end
      if (held) hold_input(0);
    endtask

    // Queued records can complete faster than the host finishes the one before, so REC_COUNT is
    // allowed to run ahead by as many records as are queued, never further.
    task automatic wait_done(int unsigned k, bit quiet = 0);
      word_t count;
      word_t ahead;
      int unsigned allowed = pending > 0 ? pending : 1;
      longint unsigned start = cycle;
      forever begin
        host.rd(REG_REC_COUNT, count);
        ahead = count - rec_count;
        if (ahead > word_t'(allowed)) begin
          fail($sformatf(
               "record %0d completion: REC_COUNT %0d is %0d past %0d with %0d records queued",
               k,
               count,
               ahead,
               rec_count,
               allowed
               ));
          break;
        end
        if (ahead != 0) break;
        if (cycle - start > 64'd20_000_000) begin
          fail($sformatf("record %0d completion: REC_COUNT stayed %0d for 20000000 cycles", k,
                         count));
          break;
        end
        clocks(32);
      end
      rec_count++;
      if (pending > 0) pending--;
      if (pending == 0) armed = 0;
      finish_record(k, quiet);
    endtask

    // every record of a case in order, or queued back to back
    task automatic run_records(string dir, run_opts_t opt);
      int unsigned last = opt.last < records.size() ? opt.last : records.size() - 1;
      process noise;
      bit noise_on = 0;
      for (int unsigned k = opt.first; k <= last; k++) begin
        start_record(k, dir, opt);
        if (!opt.back_to_back) wait_done(k);
      end
      if (opt.back_to_back) begin
        queued = 1;
        if (opt.host_noise) begin
          noise_on = 1;
          fork
            begin
              noise = process::self();
              host_noise();
            end
          join_none
        end
        for (int unsigned k = opt.first; k <= last; k++) wait_done(k, k != last);
        if (noise_on) noise.kill();
        queued = 0;
      end
    endtask

    // record-class shadow and staging rewritten while queued records run
    task automatic host_noise();
      forever begin
        addr_t addr = rng.percent(
            50
        ) ? REG_REC + addr_t'(4 * rng.below(
            9
        )) : REG_DESC + addr_t'(4 * rng.below(
            8
        ));
        host.wr(addr, word_t'(rng.next()));
        clocks(rng.range(0, 40));
      end
    endtask

    // results of one record: status, regions or beats, and the invariants
    task automatic finish_record(int unsigned k, bit quiet);
      record_t r = records[k];
      string base = $sformatf("%s/result_%0d", out_dir, r.index);
      word_t value;
      word_t enable;
      word_t count;
      int unsigned done_last;
      bit done_due = 0;
      int fd;
      int unsigned symbols = 0;
      longint unsigned digest = 64'hcbf2_9ce4_8422_2325;

      // status and interrupts
      if (!quiet) begin
        rd(REG_REC_STATUS, value);
        if (value[2:0] !== expects[k].rec_status[2:0])
          fail($sformatf(
               "record %0d: REC_STATUS 0x%08h, expected 0x%08h", k, value, expects[k].rec_status));
      end
      // REC_DONE is one sticky bit for every record, so it must be set when any record that
      // completed after the last clear and before this read asked for it
      rd(REG_REC_COUNT, count);
      rd(REG_INT_STATUS, value);
      rd(REG_INT_ENABLE, enable);
      done_last = k + int'(count - rec_count);
      for (int unsigned j = k + done_hidden; j <= done_last; j++)
      if (expects.exists(j) && expects[j].irq_on_done) done_due = 1;
      if (done_due && !value[IRQ_REC_DONE]) begin
        if (done_last == k)
          fail($sformatf("record %0d: INT_STATUS.REC_DONE not set (0x%08h)", k, value));
        else
          fail($sformatf(
               "records %0d to %0d: INT_STATUS.REC_DONE not set (0x%08h)",
               k + done_hidden,
               done_last,
               value
               ));
      end
      if (expects[k].rec_status[0] && !value[IRQ_RD_ERR])
        fail($sformatf("record %0d: INT_STATUS.RD_ERR not set", k));
      if (expects[k].rec_status[1] && !value[IRQ_WR_ERR])
        fail($sformatf("record %0d: INT_STATUS.WR_ERR not set", k));
      if (expects[k].rec_status[2] && !value[IRQ_LEN_ERR])
        fail($sformatf("record %0d: INT_STATUS.LEN_ERR not set", k));
      if (!quiet && expects[k].rec_status == 0 && value[IRQ_RD_ERR] | value[IRQ_WR_ERR] | value[IRQ_LEN_ERR])
        fail($sformatf("record %0d: error interrupt 0x%08h on a clean record", k, value));
      if ((value & enable) != 0 && sys.irq_o !== 1'b1)
        fail($sformatf(
             "record %0d: irq_o low with INT_STATUS 0x%08h enabled 0x%08h", k, value, enable));
      clear_interrupts(value & ~((32'h1 << IRQ_RD_ERR) | (32'h1 << IRQ_WR_ERR)));
      rd(REG_REC_COUNT, count);
      done_hidden = int'(count - rec_count);

      // what entered ingest
      if (!quiet && !source_bound) begin
        if (expects[k].from_source)
          fail($sformatf("record %0d: a record cut short needs the source monitor", k));
        else if (k == 0)
          $display("ingest byte counts not checked: no source monitor bound");
      end else if (!quiet) begin
        if (expects[k].from_source) begin
          expects[k].input_bytes = source_bytes;
          expects[k].input_error = source_error;
          expects[k].cut = 1;
        end else if (source_bytes != expects[k].input_bytes || source_error != expects[k].input_error) begin
          fail($sformatf(
               "record %0d: ingest took %0d bytes (error %0d), expected %0d (error %0d)",
               k,
               source_bytes,
               source_error,
               expects[k].input_bytes,
               expects[k].input_error
               ));
        end
      end

      fd = $fopen({base, "_status.txt"}, "w");
      if (fd == 0) fail($sformatf("cannot write %s_status.txt", base));
      foreach (expects[k].commit_vidx[i])
        $fdisplay(fd, "commit_vidx %0d", expects[k].commit_vidx[i]);
      if (expects[k].cut) begin
        $fdisplay(fd, "input_bytes %0d", expects[k].input_bytes);
        $fdisplay(fd, "input_error %0d", expects[k].input_error);
      end
      $fdisplay(fd, "counters %0d", !quiet);
      if (!quiet) write_counters(fd);
      $fclose(fd);

      if (stream_build) begin
        int unsigned first = sink_position;
        bit closed = 0;
        fd = $fopen({base, "_stream.hex"}, "w");
        while (sink_position < snk.beats.size()) begin
          sbeat_t b = snk.beats[sink_position++];
          int unsigned slots = $countones(b.keep[31:0]) / 8;
          $fdisplay(fd, "%h %h %h %h", b.last, b.user, b.keep, b.data);
          digest = fnv(digest, b.data ^ beat_t'(b.keep) ^ beat_t'({b.last, b.user}));
          if (b.user[0] != (sink_position - 1 == first))
            fail($sformatf(
                 "record %0d: TUSER.SOR %0b on beat %0d", k, b.user[0], sink_position - 1 - first));
          if (b.user[1] != b.last || b.user[3])
            fail($sformatf("record %0d: TUSER 0x%02h with TLAST %0b", k, b.user, b.last));
          if (b.keep[31:0] != 32'((64'h1 << (8 * slots)) - 1)
              || b.keep[63:32] != 32'((64'h1 << (2 * slots)) - 1))
            fail($sformatf("record %0d: TKEEP 0x%016h is not a slot pattern", k, b.keep));
          if (!b.last && slots != VEC_SYMBOLS)
            fail($sformatf(
                 "record %0d: beat %0d holds %0d slots before the last",
                 k,
                 sink_position - 1 - first,
                 slots
                 ));
          symbols += slots;
          if (b.last) begin
            closed = 1;
            break;
          end
        end
        $fclose(fd);
        if (!closed) fail($sformatf("record %0d: output packet has no TLAST", k));
      end else begin
        int sym[$];
        int dec[$];
        mem.written_region(r.sym, 64'h0100_0000, sym);
        mem.written_region(r.dec, 64'h0100_0000, dec);
        write_region({base, "_sym.hex"}, sym);
        write_region({base, "_dec.hex"}, dec);
        foreach (sym[i])
        if (sym[i] < 0) begin
          fail($sformatf("record %0d: symbol byte %0d unwritten inside the region", k, i));
          break;
        end
        foreach (dec[i])
        if (dec[i] < 0) begin
          fail($sformatf("record %0d: decision byte %0d unwritten inside the region", k, i));
          break;
        end
        symbols = sym.size() / 8;
        if (sym.size() % 8 != 0 || dec.size() != 2 * symbols)
          fail($sformatf(
               "record %0d: %0d symbol bytes and %0d decision bytes", k, sym.size(), dec.size()));
        if (!quiet && !queued && mem.bytes_written - expects[k].written_before != 10 * symbols)
          fail($sformatf(
               "record %0d: %0d bytes written, %0d inside its regions",
               k,
               mem.bytes_written - expects[k].written_before,
               10 * symbols
               ));
        foreach (sym[i]) digest = fnv(digest, beat_t'(sym[i]));
        foreach (dec[i]) digest = fnv(digest, beat_t'(dec[i]));
      end
      expects[k].symbols = symbols;
      expects[k].digest  = digest;
      check_count(k);
      records_checked++;
      $display("record %0d: %0d symbol times, input %0d bytes", k, symbols, expects[k].input_bytes);
    endtask

    // symbols out equal samples in divided by the oversampling ratio, within one
    // With the timing loop closed the count follows the sample clock of the source, which only the
    // case checker knows, so it is checked there against the ratio the record was sampled at.
    function automatic void check_count(int unsigned k);
      real samples = real'(expects[k].input_bytes) / (expects[k].format[0] ? 8.0 : 4.0);
      real osr = 2.0 * real'(expects[k].ratio) / real'(64'h1 << RATIO_FRAC);
      real want = samples / osr;
      real diff = real'(expects[k].symbols) - want;
      if (expects[k].timing_closed) return;
      if (diff > 1.0 || diff < -1.0)
        fail($sformatf(
             "record %0d: %0d symbols from %0.0f samples at %0.4f samples per symbol",
             k,
             expects[k].symbols,
             samples,
             osr
             ));
    endfunction

    function automatic longint unsigned fnv(longint unsigned hash, beat_t value);
      for (int i = 0; i < AXI_DATA_W / 64; i++) hash = (hash ^ value[64*i+:64]) * 64'h100_0000_01b3;
      return hash;
    endfunction

    function automatic void write_region(string path, const ref int data[$]);
      int fd = $fopen(path, "w");
      string line = "";
      if (fd == 0) begin
        fail($sformatf("cannot write %s", path));
        return;
      end
      foreach (data[i]) begin
        line = {line, data[i] < 0 ? "xx" : $sformatf("%02x", data[i])};
        if (i % 32 == 31) begin
          $fdisplay(fd, "%s", line);
          line = "";
        end
      end
      if (line.len() > 0) $fdisplay(fd, "%s", line);
      $fclose(fd);
    endfunction

    task automatic write_counters(int fd);
      string names [5] = '{"bits", "errors", "sync", "loss", "slips"};
      word_t value;
      for (int pol = 0; pol < NUM_POL; pol++) begin
        addr_t base = pol == 0 ? REG_BER_X : REG_BER_Y;
        string tag = pol == 0 ? "x" : "y";
        rd(base, value);
        $fdisplay(fd, "ber_%s_lock %0d", tag, value[0]);
        $fdisplay(fd, "ber_%s_hypothesis %0d", tag, value[7:4]);
        for (int c = 0; c < 5; c++) begin
          logic [47:0] count;
          host.rd48(base + addr_t'(8 + 8 * c), count);
          $fdisplay(fd, "ber_%s_%s %0d", tag, names[c], count);
        end
      end
      for (int i = 0; i < 4; i++) begin
        rd(REG_EST + addr_t'(4 * i), value);
        $fdisplay(fd, "%s%0d 0x%08h", i < 2 ? "dc_est" : "gain_est", i % 2, value);
      end
    endtask

    // bus events of the cover plan, one name and count a line
    function automatic void write_cover();
      int fd;
      if (out_dir == "") return;
      fd = $fopen({out_dir, "/cover.txt"}, "w");
      if (fd == 0) begin
        fail($sformatf("cannot write %s/cover.txt", out_dir));
        return;
      end
      if (mem != null) begin
        $fdisplay(fd, "mem.read_full %0d", mem.rd_full_taken);
        $fdisplay(fd, "mem.read_error_behind %0d", mem.rd_errors_behind);
        $fdisplay(fd, "mem.w_before_aw %0d", mem.w_early);
        $fdisplay(fd, "mem.write_error %0d", mem.wr_errors_sent);
        $fdisplay(fd, "mem.w_stall %0d", mem.w_stalled);
      end
      if (src != null) begin
        $fdisplay(fd, "stream.input_gap %0d", src.gaps);
        $fdisplay(fd, "stream.output_stall %0d", snk.stalled);
      end
      $fclose(fd);
    endfunction

    task automatic finish();
      write_cover();
      if (mem != null)
        $display(
            "cover: read peak outstanding %0d, write peak outstanding %0d, read errors %0d, write errors %0d, W before AW %0d, R stalls %0d, W stalls %0d",
            mem.rd_outstanding_peak,
            mem.wr_outstanding_peak,
            mem.rd_errors_sent,
            mem.wr_errors_sent,
            mem.w_early,
            mem.r_stalled,
            mem.w_stalled
        );
      if (src != null)
        $display(
            "cover: input packets %0d, input gaps %0d, output beats %0d, output stalls %0d",
            src.packets_sent,
            src.gaps,
            snk.beats.size(),
            snk.stalled
        );
      $display("cover: records checked %0d, host writes %0d, host reads %0d", records_checked,
               host.writes, host.reads);
      if (error_count == 0) $display("PASS %s", test_name);
      else $display("FAIL %s: %0d errors", test_name, error_count);
      $finish;
    endtask

  endclass

endpackage
