package vn_tb_pkg;

  import vn_eq_pkg::*;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  typedef logic [AXI_DATA_W-1:0] beat_t;
  typedef logic [AXI_STRB_W-1:0] strb_t;
  typedef byte unsigned bytes_t[$];

  // error count shared by every checker, read by the final verdict
  int unsigned error_count = 0;

  // bound monitors inside the core
  bit monitors_on = 0;
  // set by the source monitor, which binds to the RTL of ingest and not to a netlist
  bit source_bound = 0;
  int unsigned source_bytes = 0;
  bit source_error = 0;
  bit source_ended = 0;

  function automatic void fail(string msg);
    error_count++;
    $error("%s", msg);
  endfunction

  // xorshift64*: the same sequence in every simulator for a given seed
  class vn_rng;
    local longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9e37_79b9_7f4a_7c15;
      if (state == 0) state = 1;
      repeat (4) void'(next());
    endfunction

    function longint unsigned next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_f491_4f6c_dd1d;
    endfunction

    function int unsigned below(int unsigned n);
      longint unsigned value = next() >> 32;
      if (n == 0) return 0;
      return int'(value % longint'(n));
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    function bit percent(int unsigned pct);
      return below(100) < pct;
    endfunction
  endclass

  // AXI4-Lite host
  typedef enum int {
    WR_TOGETHER,
    WR_AW_FIRST,
    WR_W_FIRST
  } wr_order_e;

  class vn_host_bfm;
    virtual vn_tb_axil_if vif;
    vn_rng rng;
    wr_order_e order = WR_TOGETHER;
    bit random_order = 0;
    int unsigned max_skew = 3;
    int unsigned timeout = 10000;
    int unsigned writes = 0;
    int unsigned reads = 0;
    local semaphore wr_lock;
    local semaphore rd_lock;

    function new(virtual vn_tb_axil_if vif, longint unsigned seed);
      this.vif = vif;
      rng = new(seed);
      wr_lock = new(1);
      rd_lock = new(1);
    endfunction

    task automatic idle();
      vif.awvalid <= 1'b0;
      vif.awaddr  <= '0;
      vif.awprot  <= '0;
      vif.wvalid  <= 1'b0;
      vif.wdata   <= '0;
      vif.wstrb   <= '0;
      vif.bready  <= 1'b0;
      vif.arvalid <= 1'b0;
      vif.araddr  <= '0;
      vif.arprot  <= '0;
      vif.rready  <= 1'b0;
    endtask

    local task automatic wait_aw(string what);
      int unsigned cycles = 0;
      do begin
        @(posedge vif.clk_i);
        if (++cycles > timeout) begin
          fail($sformatf("host: %s not accepted in %0d cycles", what, timeout));
          break;
        end
      end while (!(vif.awvalid && vif.awready));
      vif.awvalid <= 1'b0;
    endtask

    local task automatic wait_w(string what);
      int unsigned cycles = 0;
      do begin
        @(posedge vif.clk_i);
        if (++cycles > timeout) begin
          fail($sformatf("host: %s not accepted in %0d cycles", what, timeout));
          break;
        end
      end while (!(vif.wvalid && vif.wready));
      vif.wvalid <= 1'b0;
    endtask

    local task automatic send_aw(logic [AXIL_ADDR_W-1:0] addr);
      vif.awaddr  <= addr;
      vif.awprot  <= 3'(rng.below(8));
      vif.awvalid <= 1'b1;
      wait_aw($sformatf("write address 0x%05h", addr));
    endtask

    local task automatic send_w(logic [AXIL_DATA_W-1:0] data, logic [AXIL_STRB_W-1:0] strb);
      vif.wdata  <= data;
      vif.wstrb  <= strb;
      vif.wvalid <= 1'b1;
      wait_w("write data");
    endtask

    // the write is launched on the next clock edge
    task automatic write(input logic [AXIL_ADDR_W-1:0] addr, input logic [AXIL_DATA_W-1:0] data,
                         output logic [1:0] resp, input logic [AXIL_STRB_W-1:0] strb = '1);
      wr_order_e   how = order;
      int unsigned skew = rng.range(1, max_skew);
      int unsigned cycles = 0;
      wr_lock.get();
      if (random_order) how = wr_order_e'(rng.below(3));
      @(posedge vif.clk_i);
      case (how)
        WR_AW_FIRST: begin
          fork
            send_aw(addr);
            begin
              repeat (skew) @(posedge vif.clk_i);
              send_w(data, strb);
            end
          join
        end
        WR_W_FIRST: begin
          fork
            send_w(data, strb);
            begin
              repeat (skew) @(posedge vif.clk_i);
              send_aw(addr);
            end
          join
        end
        default: begin
          vif.awaddr  <= addr;
          vif.awprot  <= 3'(rng.below(8));
          vif.awvalid <= 1'b1;
          vif.wdata   <= data;
          vif.wstrb   <= strb;
          vif.wvalid  <= 1'b1;
          fork
            wait_aw($sformatf("write address 0x%05h", addr));
            wait_w("write data");
          join
        end
      endcase

      vif.bready <= 1'b1;
      do begin
        @(posedge vif.clk_i);
        if (++cycles > timeout) begin
          fail($sformatf("host: no write response for 0x%05h", addr));
          break;
        end
      end while (!vif.bvalid);
      resp = vif.bresp;
      vif.bready <= 1'b0;
      writes++;
      wr_lock.put();
    endtask

    task automatic read(input logic [AXIL_ADDR_W-1:0] addr, output logic [AXIL_DATA_W-1:0] data,
                        output logic [1:0] resp);
      int unsigned cycles = 0;
      rd_lock.get();
      @(posedge vif.clk_i);
      vif.araddr  <= addr;
      vif.arprot  <= 3'(rng.below(8));
      vif.arvalid <= 1'b1;
      do begin
        @(posedge vif.clk_i);
        if (++cycles > timeout) begin
          fail($sformatf("host: read address 0x%05h not accepted", addr));
          break;
        end
      end while (!vif.arready);
      vif.arvalid <= 1'b0;
      vif.rready  <= 1'b1;
      cycles = 0;
      do begin
        @(posedge vif.clk_i);
        if (++cycles > timeout) begin
          fail($sformatf("host: no read data for 0x%05h", addr));
          break;
        end
      end while (!vif.rvalid);
      data = vif.rdata;
      resp = vif.rresp;
      vif.rready <= 1'b0;
      reads++;
      rd_lock.put();
    endtask

    // checked forms
    task automatic wr(logic [AXIL_ADDR_W-1:0] addr, logic [AXIL_DATA_W-1:0] data,
                      logic [1:0] expect_resp = RESP_OKAY);
      logic [1:0] resp;
      write(addr, data, resp);
      if (resp !== expect_resp)
        fail($sformatf("host: write 0x%05h got response %0d, expected %0d", addr, resp, expect_resp
             ));
    endtask

    task automatic rd(input logic [AXIL_ADDR_W-1:0] addr, output logic [AXIL_DATA_W-1:0] data,
                      input logic [1:0] expect_resp = RESP_OKAY);
      logic [1:0] resp;
      read(addr, data, resp);
      if (resp !== expect_resp)
        fail($sformatf("host: read 0x%05h got response %0d, expected %0d", addr, resp, expect_resp
             ));
    endtask

    task automatic rd_expect(logic [AXIL_ADDR_W-1:0] addr, logic [AXIL_DATA_W-1:0] expect_data,
                             logic [AXIL_DATA_W-1:0] mask = '1, string what = "");
      logic [AXIL_DATA_W-1:0] data;
      rd(addr, data);
      if ((data & mask) !== (expect_data & mask))
        fail($sformatf(
             "host: %s read 0x%05h = 0x%08h, expected 0x%08h (mask 0x%08h)",
             what,
             addr,
             data,
             expect_data,
             mask
             ));
    endtask

    // 48-bit counter, low word first so the high half is latched
    task automatic rd48(input logic [AXIL_ADDR_W-1:0] addr, output logic [47:0] value);
      logic [AXIL_DATA_W-1:0] low;
      logic [AXIL_DATA_W-1:0] high;
      rd(addr, low);
      rd(addr + 4, high);
      value = {high[15:0], low};
    endtask
  endclass

  // AXI4 memory slave
  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           beats;
    longint unsigned       due;
  } burst_t;

  typedef struct {
    beat_t data;
    strb_t strb;
    logic  last;
  } wbeat_t;

  typedef struct {
    logic [1:0]      resp;
    longint unsigned due;
  } bresp_t;

  class vn_mem_slave;
    virtual vn_tb_axi_if vif;
    vn_rng rng;

    // memory, one entry per 64-byte beat, with the bytes the master has written
    beat_t mem[longint unsigned];
    strb_t written[longint unsigned];
    longint unsigned bytes_written = 0;

    // timing knobs
    int unsigned rd_lat_min = 10;
    int unsigned rd_lat_max = 40;
    int unsigned ar_stall_pct = 0;
    int unsigned r_stall_pct = 0;
    int unsigned aw_stall_pct = 0;
    int unsigned w_stall_pct = 0;
    int unsigned b_stall_pct = 0;
    int unsigned b_lat_min = 2;
    int unsigned b_lat_max = 20;
    int unsigned rd_max_outstanding = MAX_OUTSTANDING;
    int unsigned wr_max_outstanding = MAX_OUTSTANDING;
    bit r_pause = 0;
    bit wr_err_store = 0;

    // one-shot error injection keyed by beat address (reads) or burst address (writes)
    logic [1:0] rd_err_at[longint unsigned];
    logic [1:0] wr_err_at[longint unsigned];

    // statistics
    longint unsigned cycle = 0;
    int unsigned rd_bursts = 0;
    int unsigned rd_beats = 0;
    int unsigned rd_errors_sent = 0;
    int unsigned wr_bursts = 0;
    int unsigned wr_beats = 0;
    int unsigned wr_errors_sent = 0;
    int unsigned rd_outstanding_peak = 0;
    int unsigned rd_full_taken = 0;
    int unsigned rd_errors_behind = 0;
    int unsigned wr_outstanding_peak = 0;
    int unsigned r_stalled = 0;
    int unsigned w_stalled = 0;
    int unsigned w_early = 0;
    longint unsigned last_activity = 0;

    // read state
    local burst_t ar_q[$];
    local int unsigned r_beat = 0;
    local longint unsigned last_r_due = 0;

    // write state
    local burst_t aw_q[$];
    local wbeat_t w_q[$];
    local bresp_t b_q[$];
    local int unsigned wr_in_flight = 0;

    function new(virtual vn_tb_axi_if vif, longint unsigned seed);
      this.vif = vif;
      rng = new(seed);
    endfunction

    function void reseed(longint unsigned seed);
      rng = new(seed);
    endfunction

    // backdoor access
    function void write_byte(longint unsigned addr, byte unsigned value);
      longint unsigned index = addr >> 6;
      beat_t beat = mem.exists(index) ? mem[index] : '0;
      beat[9'(8*(addr%64))+:8] = value;
      mem[index] = beat;
    endfunction

    function byte unsigned read_byte(longint unsigned addr);
      longint unsigned index = addr >> 6;
      if (!mem.exists(index)) return 8'h00;
      return mem[index][9'(8*(addr%64))+:8];
    endfunction

    function void load(longint unsigned addr, const ref bytes_t data);
      foreach (data[i]) write_byte(addr + longint'(i), data[i]);
    endfunction

    function void fill(longint unsigned addr, longint unsigned length, byte unsigned value);
      for (longint unsigned i = 0; i < length; i++) write_byte(addr + i, value);
    endfunction

    function void dump(longint unsigned addr, longint unsigned length, ref bytes_t data);
      data.delete();
      for (longint unsigned i = 0; i < length; i++) data.push_back(read_byte(addr + i));
    endfunction

    // bytes written by the master in [base, base + limit), up to the last one; -1 where unwritten
    function void written_region(longint unsigned base, longint unsigned limit, ref int data[$]);
      longint unsigned index;
      longint unsigned first = base >> 6;
      longint unsigned stop = (base + limit) >> 6;
      longint unsigned end_index = first;
      data.delete();
      index = first;
      if (written.exists(index) != 0 || written.next(index) != 0) begin
        while (index < stop) begin
          end_index = index + 1;
          if (written.next(index) == 0) break;
        end
      end
      for (longint unsigned i = first; i < end_index; i++) begin
        for (int k = 0; k < AXI_STRB_W; k++) begin
          if (written.exists(i) && written[i][k]) data.push_back(int'(mem[i][8*k+:8]));
          else data.push_back(-1);
        end
      end
      while (data.size() > 0 && data[$] < 0) void'(data.pop_back());
    endfunction

    function int unsigned rd_outstanding();
      return ar_q.size();
    endfunction

    function int unsigned wr_outstanding();
      return wr_in_flight;
    endfunction

    function bit idle();
      return ar_q.size() == 0 && aw_q.size() == 0 && w_q.size() == 0 && b_q.size() == 0
             && wr_in_flight == 0;
    endfunction

    local function void check_burst(string kind, logic [AXI_ADDR_W-1:0] addr,
                                    logic [AXI_LEN_W-1:0] len, logic [2:0] size, logic [1:0] burst,
                                    logic [AXI_ID_W-1:0] id);
      longint unsigned first = 64'(addr);
      longint unsigned last = first + (longint'(len) + 1) * BEAT_BYTES - 1;
      if (size != 3'd6) fail($sformatf("mem: %s size %0d, expected 6", kind, size));
      if (burst != 2'b01) fail($sformatf("mem: %s burst type %0d, expected INCR", kind, burst));
      if (int'(len) >= BURST_BEATS)
        fail($sformatf("mem: %s length %0d beats over %0d", kind, len + 1, BURST_BEATS));
      if (first % 64'(BEAT_BYTES) != 0)
        fail($sformatf("mem: %s address 0x%010h not beat aligned", kind, addr));
      if ((first >> 12) != (last >> 12))
        fail($sformatf("mem: %s 0x%010h + %0d beats crosses 4 KB", kind, addr, len + 1));
      if (id != '0) fail($sformatf("mem: %s id %0d, expected 0", kind, id));
    endfunction

    task automatic run();
      forever begin
        @(posedge vif.clk_i);
        if (!vif.rst_ni) begin
          ar_q.delete();
          aw_q.delete();
          w_q.delete();
          b_q.delete();
          r_beat = 0;
          wr_in_flight = 0;
          vif.arready <= 1'b0;
          vif.rvalid  <= 1'b0;
          vif.rid     <= '0;
          vif.rdata   <= '0;
          vif.rresp   <= '0;
          vif.rlast   <= 1'b0;
          vif.awready <= 1'b0;
          vif.wready  <= 1'b0;
          vif.bvalid  <= 1'b0;
          vif.bid     <= '0;
          vif.bresp   <= '0;
        end else begin
          step();
        end
        cycle++;
      end
    endtask

    local task automatic step();
      bit ar_fire = vif.arvalid && vif.arready;
      bit r_fire = vif.rvalid && vif.rready;
      bit aw_fire = vif.awvalid && vif.awready;
      bit w_fire = vif.wvalid && vif.wready;
      bit b_fire = vif.bvalid && vif.bready;

      if (ar_fire || r_fire || aw_fire || w_fire || b_fire) last_activity = cycle;

      // read address
      if (ar_fire) begin
        burst_t b;
        longint unsigned due;
        check_burst("read", vif.araddr, vif.arlen, vif.arsize, vif.arburst, vif.arid);
        if (vif.arcache != 4'b0011) fail($sformatf("mem: arcache %b", vif.arcache));
        due = cycle + longint'(rng.range(rd_lat_min, rd_lat_max));
        if (due < last_r_due) due = last_r_due;
        last_r_due = due;
        b.addr = vif.araddr;
        b.beats = int'(vif.arlen) + 1;
        b.due = due;
        ar_q.push_back(b);
        rd_bursts++;
        if (ar_q.size() > rd_outstanding_peak) rd_outstanding_peak = ar_q.size();
        if (ar_q.size() == MAX_OUTSTANDING) rd_full_taken++;
      end

      // read data
      if (r_fire) begin
        rd_beats++;
        r_beat++;
        if (r_beat == ar_q[0].beats) begin
          void'(ar_q.pop_front());
          r_beat = 0;
        end
      end
      if (!vif.rvalid || r_fire) begin
        if (ar_q.size() > 0 && cycle >= ar_q[0].due && !r_pause) begin
          if (rng.percent(r_stall_pct)) begin
            vif.rvalid <= 1'b0;
            r_stalled++;
          end else begin
            longint unsigned addr = 64'(ar_q[0].addr) + longint'(r_beat) * BEAT_BYTES;
            logic [1:0] resp = RESP_OKAY;
            if (rd_err_at.exists(addr)) begin
              resp = rd_err_at[addr];
              rd_err_at.delete(addr);
              rd_errors_sent++;
              if (ar_q.size() > 1) rd_errors_behind++;
            end
            vif.rvalid <= 1'b1;
            vif.rid    <= '0;
            vif.rdata  <= (resp == RESP_OKAY && mem.exists(addr >> 6)) ? mem[addr>>6] : '0;
            vif.rresp  <= resp;
            vif.rlast  <= (r_beat + 1 == ar_q[0].beats);
          end
        end else begin
          vif.rvalid <= 1'b0;
          vif.rlast  <= 1'b0;
        end
      end
      vif.arready <= (ar_q.size() < rd_max_outstanding) && !rng.percent(ar_stall_pct);

      // write address
      if (aw_fire) begin
        burst_t b;
        check_burst("write", vif.awaddr, vif.awlen, vif.awsize, vif.awburst, vif.awid);
        b.addr  = vif.awaddr;
        b.beats = int'(vif.awlen) + 1;
        b.due   = 0;
        aw_q.push_back(b);
        wr_in_flight++;
        wr_bursts++;
        if (wr_in_flight > wr_outstanding_peak) wr_outstanding_peak = wr_in_flight;
      end

      // write data, held until its address arrives
      if (w_fire) begin
        wbeat_t w;
        if (aw_q.size() == 0 || w_q.size() >= aw_q[0].beats) w_early++;
        w.data = vif.wdata;
        w.strb = vif.wstrb;
        w.last = vif.wlast;
        w_q.push_back(w);
        wr_beats++;
      end
      while (aw_q.size() > 0 && w_q.size() >= aw_q[0].beats) retire_write();
      if (aw_q.size() > 0) begin
        foreach (w_q[i]) begin
          if (w_q[i].last && i + 1 < aw_q[0].beats) begin
            fail($sformatf(
                 "mem: wlast on beat %0d of a %0d-beat burst at 0x%010h",
                 i + 1,
                 aw_q[0].beats,
                 aw_q[0].addr
                 ));
            w_q[i].last = 1'b0;
          end
        end
      end
      vif.awready <= (wr_in_flight < wr_max_outstanding) && !rng.percent(aw_stall_pct);
      if (rng.percent(w_stall_pct)) begin
        vif.wready <= 1'b0;
        if (vif.wvalid) w_stalled++;
      end else begin
        vif.wready <= 1'b1;
      end

      // write response
      if (b_fire) begin
        void'(b_q.pop_front());
        wr_in_flight--;
      end
      if (!vif.bvalid || b_fire) begin
        if (b_q.size() > 0 && cycle >= b_q[0].due && !rng.percent(b_stall_pct)) begin
          vif.bvalid <= 1'b1;
          vif.bid    <= '0;
          vif.bresp  <= b_q[0].resp;
        end else begin
          vif.bvalid <= 1'b0;
        end
      end
    endtask

    local function void retire_write();
      burst_t b = aw_q.pop_front();
      bresp_t r;
      logic [1:0] resp = RESP_OKAY;
      for (int unsigned i = 0; i < b.beats; i++) begin
        longint unsigned addr = 64'(b.addr) + longint'(i) * BEAT_BYTES;
        if (wr_err_at.exists(addr)) begin
          resp = wr_err_at[addr];
          wr_err_at.delete(addr);
        end
      end
      for (int unsigned i = 0; i < b.beats; i++) begin
        wbeat_t w = w_q.pop_front();
        longint unsigned index = 64'(b.addr >> 6) + longint'(i);
        if ((i + 1 == b.beats) != w.last)
          fail($sformatf(
               "mem: wlast %0b on beat %0d of a %0d-beat burst at 0x%010h",
               w.last,
               i + 1,
               b.beats,
               b.addr
               ));
        if (resp == RESP_OKAY || wr_err_store) begin
          beat_t old = mem.exists(index) ? mem[index] : '0;
          strb_t mask = written.exists(index) ? written[index] : '0;
          for (int k = 0; k < AXI_STRB_W; k++) begin
            if (w.strb[k] && $isunknown(w.data[8*k+:8]))
              fail($sformatf("mem: unknown write data in byte %0d at 0x%010h", k, 64 * index));
            if (w.strb[k]) begin
              old[8*k+:8] = w.data[8*k+:8];
              bytes_written++;
            end
          end
          mem[index] = old;
          written[index] = mask | w.strb;
        end
      end
      if (resp != RESP_OKAY) wr_errors_sent++;
      r.resp = resp;
      r.due  = cycle + longint'(rng.range(b_lat_min, b_lat_max));
      b_q.push_back(r);
    endfunction
  endclass

  // AXI4-Stream capture source
  typedef struct {
    bytes_t data;
    int unsigned id;
  } packet_t;

  class vn_stream_source;
    virtual vn_tb_axis_if vif;
    vn_rng rng;
    int unsigned gap_pct = 0;
    int unsigned max_gap = 4;
    bit hold = 0;
    int unsigned packets_sent = 0;
    int unsigned beats_sent = 0;
    int unsigned gaps = 0;
    longint unsigned last_activity = 0;
    longint unsigned cycle = 0;
    local packet_t pending[$];
    local int unsigned offset = 0;
    local int unsigned gap = 0;
    local bit drop = 0;

    function new(virtual vn_tb_axis_if vif, longint unsigned seed);
      this.vif = vif;
      rng = new(seed);
    endfunction

    function void send(const ref bytes_t data, input int unsigned id = 0);
      packet_t p;
      p.data = data;
      p.id   = id;
      pending.push_back(p);
    endfunction

    function bit idle();
      return pending.size() == 0;
    endfunction

    // a hardware reset of the receiver ends the packet in progress
    function void abandon();
      drop = 1;
    endfunction

    function int unsigned queued();
      return pending.size();
    endfunction

    // offset of the next beat in the current packet, in bytes
    function int unsigned position();
      return offset;
    endfunction

    local function void drive_beat();
      beat_t data = '0;
      strb_t keep = '0;
      int unsigned size = pending[0].data.size();
      int unsigned count = size - offset > BEAT_BYTES ? BEAT_BYTES : size - offset;
      for (int unsigned k = 0; k < count; k++) begin
        data[8*k+:8] = pending[0].data[offset+k];
        keep[k] = 1'b1;
      end
      vif.tvalid <= 1'b1;
      vif.tdata  <= data;
      vif.tkeep  <= keep;
      vif.tlast  <= (offset + count >= size);
      vif.tuser  <= '0;
    endfunction

    task automatic run();
      vif.tvalid <= 1'b0;
      vif.tdata  <= '0;
      vif.tkeep  <= '0;
      vif.tlast  <= 1'b0;
      vif.tuser  <= '0;
      forever begin
        @(posedge vif.clk_i);
        cycle++;
        if (drop) begin
          drop = 0;
          pending.delete();
          offset = 0;
          gap = 0;
          vif.tvalid <= 1'b0;
          vif.tlast  <= 1'b0;
          continue;
        end
        if (vif.tvalid && vif.tready) begin
          last_activity = cycle;
          beats_sent++;
          offset += BEAT_BYTES;
          if (offset >= pending[0].data.size()) begin
            void'(pending.pop_front());
            offset = 0;
            packets_sent++;
          end
          if (rng.percent(gap_pct)) begin
            gap = rng.range(1, max_gap);
            gaps++;
          end
        end else if (vif.tvalid) begin
          continue;
        end
        if (gap > 0) begin
          gap--;
          vif.tvalid <= 1'b0;
        end else if (pending.size() > 0 && !hold) begin
          drive_beat();
        end else begin
          vif.tvalid <= 1'b0;
          vif.tlast  <= 1'b0;
        end
      end
    endtask
  endclass

  // unknown bits read as zero, for files a model reads
  function automatic beat_t known(beat_t value);
    beat_t clean;
    foreach (value[i]) clean[i] = value[i] === 1'b1;
    return clean;
  endfunction

  // AXI4-Stream result sink
  typedef struct {
    beat_t                    data;
    strb_t                    keep;
    logic                     last;
    logic [STREAM_USER_W-1:0] user;
  } sbeat_t;

  class vn_stream_sink;
    virtual vn_tb_axis_if vif;
    vn_rng rng;
    int unsigned stall_pct = 0;
    int unsigned max_stall = 8;
    longint unsigned cycle = 0;
    longint unsigned last_activity = 0;
    sbeat_t beats[$];
    int unsigned packets = 0;
    int unsigned stalled = 0;
    local int unsigned stall = 0;

    function new(virtual vn_tb_axis_if vif, longint unsigned seed);
      this.vif = vif;
      rng = new(seed);
    endfunction

    task automatic run();
      vif.tready <= 1'b0;
      forever begin
        @(posedge vif.clk_i);
        cycle++;
        if (vif.tvalid && vif.tready) begin
          sbeat_t b;
          for (int k = 0; k < AXI_STRB_W; k++) begin
            if (vif.tkeep[k] && $isunknown(vif.tdata[8*k+:8]))
              fail($sformatf("stream sink: unknown TDATA in kept byte %0d", k));
          end
          b.data = known(vif.tdata);
          b.keep = vif.tkeep;
          b.last = vif.tlast;
          b.user = vif.tuser;
          beats.push_back(b);
          if (b.last) packets++;
          last_activity = cycle;
        end
        if (stall > 0) begin
          stall--;
          vif.tready <= 1'b0;
        end else if (rng.percent(stall_pct)) begin
          stall = rng.range(0, max_stall);
          if (vif.tvalid) stalled++;
          vif.tready <= 1'b0;
        end else begin
          vif.tready <= 1'b1;
        end
      end
    endtask
  endclass

  // case files
  function automatic bit read_file(string path, ref bytes_t data);
    int fd = $fopen(path, "rb");
    int c;
    data.delete();
    if (fd == 0) return 0;
    c = $fgetc(fd);
    while (c >= 0) begin
      data.push_back(byte'(c));
      c = $fgetc(fd);
    end
    $fclose(fd);
    return 1;
  endfunction

  // hex text, 32 bytes a line, so no simulator has to write binary
  function automatic bit write_hex(string path, const ref bytes_t data);
    int fd = $fopen(path, "w");
    string line;
    if (fd == 0) return 0;
    line = "";
    foreach (data[i]) begin
      line = {line, $sformatf("%02x", data[i])};
      if (i % 32 == 31 || i + 1 == data.size()) begin
        $fdisplay(fd, "%s", line);
        line = "";
      end
    end
    $fclose(fd);
    return 1;
  endfunction

endpackage
