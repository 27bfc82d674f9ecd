// host-memory subordinate model
module fk_tb_host
  import fk_pkg::*;
  import fk_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                 awvalid_i,
    output logic                 awready_o,
    input  logic [  HostIdW-1:0] awid_i,
    input  logic [HostAddrW-1:0] awaddr_i,
    input  logic [          7:0] awlen_i,
    input  logic                 wvalid_i,
    output logic                 wready_o,
    input  logic [HostDataW-1:0] wdata_i,
    input  logic [HostStrbW-1:0] wstrb_i,
    input  logic                 wlast_i,
    output logic                 bvalid_o,
    input  logic                 bready_i,
    output logic [  HostIdW-1:0] bid_o,
    output logic [          1:0] bresp_o,
    input  logic                 arvalid_i,
    output logic                 arready_o,
    input  logic [  HostIdW-1:0] arid_i,
    input  logic [HostAddrW-1:0] araddr_i,
    input  logic [          7:0] arlen_i,
    output logic                 rvalid_o,
    input  logic                 rready_i,
    output logic [  HostIdW-1:0] rid_o,
    output logic [HostDataW-1:0] rdata_o,
    output logic [          1:0] rresp_o,
    output logic                 rlast_o
);

  // sparse memory of 16-byte lines, and unwritten lines read as zero
  host_beat_t mem[longint unsigned];

  int unsigned min_latency = 4;
  int unsigned max_latency = 40;
  int unsigned ready_percent = 100;
  longint unsigned rd_err_lo;
  longint unsigned rd_err_hi;
  int unsigned rd_err_count;
  longint unsigned wr_err_lo;
  longint unsigned wr_err_hi;
  int unsigned wr_err_count;
  longint unsigned wr_delay_lo;
  longint unsigned wr_delay_hi;
  int unsigned wr_delay;
  // reads inside a window wait until the testbench sets their due cycle
  localparam longint unsigned HeldDue = 64'hffff_ffff_ffff_ffff;
  longint unsigned hold_lo;
  longint unsigned hold_hi;
  longint unsigned cycle;
  longint unsigned read_bursts;
  longint unsigned write_bursts;

  fk_tb_rd_sched rd_sched;
  fk_tb_rd_burst rd_cur;
  fk_tb_wr_burst aw_queue[$];
  host_beat_t w_data[$];
  bit [HostStrbW-1:0] w_strb[$];
  bit w_last[$];
  fk_tb_wr_burst b_queue[$];

  initial begin
    rd_sched = new;
    rd_sched.reorder = 1'b1;
    rd_sched.interleave = 1'b1;
  end

  function automatic host_beat_t peek(longint unsigned addr);
    /*verilator no_inline_task*/
    longint unsigned key = addr >> 4;
    if (mem.exists(key)) return mem[key];
    return '0;
  endfunction

  function automatic void poke(longint unsigned addr, host_beat_t data);
    /*verilator no_inline_task*/
    mem[addr>>4] = data;
  endfunction

  function automatic void write_desc(longint unsigned addr, cmd_desc_t desc);
    /*verilator no_inline_task*/
    for (int i = 0; i < 4; i++) begin
      poke(addr + 16 * i, desc[128*i+:128]);
    end
  endfunction

  function automatic void write_word(longint unsigned addr, bit [31:0] value);
    /*verilator no_inline_task*/
    host_beat_t line = peek(addr);
    line[32*((addr>>2)&3)+:32] = value;
    poke(addr, line);
  endfunction

  function automatic void clear_memory();
    mem.delete();
  endfunction

  function automatic void set_latency(int unsigned lo, int unsigned hi);
    min_latency = lo;
    max_latency = hi;
  endfunction

  function automatic void set_backpressure(int unsigned percent);
    ready_percent = percent;
  endfunction

  function automatic void inject_read_error(longint unsigned lo, longint unsigned hi, int unsigned count);
    rd_err_lo = lo;
    rd_err_hi = hi;
    rd_err_count = count;
  endfunction

  function automatic void inject_write_error(longint unsigned lo, longint unsigned hi, int unsigned count);
    wr_err_lo = lo;
    wr_err_hi = hi;
    wr_err_count = count;
  endfunction

  // responses to writes inside a window come this many cycles later
  function automatic void delay_writes(longint unsigned lo, longint unsigned hi, int unsigned cycles);
    wr_delay_lo = lo;
    wr_delay_hi = hi;
    wr_delay = cycles;
  endfunction

  function automatic void hold_reads(longint unsigned lo, longint unsigned hi);
    hold_lo = lo;
    hold_hi = hi;
  endfunction

  function automatic bit chance(int unsigned percent);
    return percent >= 100 || $urandom_range(0, 99) < percent;
  endfunction

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
  end

  // reads
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arready_o <= 1'b0;
      rvalid_o <= 1'b0;
      rlast_o <= 1'b0;
      rid_o <= '0;
      rdata_o <= '0;
      rresp_o <= '0;
      if (rd_sched != null) rd_sched.clear();
      rd_cur = null;
    end else begin
      if (arvalid_i && arready_o) begin
        automatic longint unsigned addr = longint'(araddr_i);
        automatic int unsigned resp = AxiOkay;
        if (rd_err_count != 0 && addr >= rd_err_lo && addr < rd_err_hi) begin
          resp = AxiSlverr;
          rd_err_count--;
        end
        rd_sched.push(int'(arid_i), addr, int'(arlen_i),
                      (addr >= hold_lo && addr < hold_hi) ? HeldDue : cycle + $urandom_range(min_latency, max_latency),
                      resp);
        read_bursts++;
      end
      arready_o <= chance(ready_percent);

      if (rvalid_o && rready_i) begin
        rd_sched.advance(rd_cur);
        rd_cur = null;
      end
      if (!rvalid_o || rready_i) begin
        automatic fk_tb_rd_burst b = rd_sched.pick(cycle);
        if (b != null) begin
          rd_cur = b;
          rvalid_o <= 1'b1;
          rid_o <= HostIdW'(b.id);
          rdata_o <= peek(b.addr + 16 * b.beat);
          rresp_o <= 2'(b.resp);
          rlast_o <= (b.beat == b.len);
        end else begin
          rvalid_o <= 1'b0;
          rlast_o  <= 1'b0;
        end
      end
    end
  end

  // writes
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready_o <= 1'b0;
      wready_o <= 1'b0;
      bvalid_o <= 1'b0;
      bid_o <= '0;
      bresp_o <= '0;
      aw_queue.delete();
      w_data.delete();
      w_strb.delete();
      w_last.delete();
      b_queue.delete();
    end else begin
      if (awvalid_i && awready_o) begin
        automatic fk_tb_wr_burst aw = new;
        aw.id   = int'(awid_i);
        aw.addr = longint'(awaddr_i);
        aw.len  = int'(awlen_i);
        aw.resp = AxiOkay;
        if (wr_err_count != 0 && aw.addr >= wr_err_lo && aw.addr < wr_err_hi) begin
          aw.resp = AxiSlverr;
          wr_err_count--;
        end
        aw_queue.push_back(aw);
      end
      if (wvalid_i && wready_o) begin
        w_data.push_back(wdata_i);
        w_strb.push_back(wstrb_i);
        w_last.push_back(wlast_i);
      end
      awready_o <= chance(ready_percent);
      wready_o  <= chance(ready_percent);

      if (aw_queue.size() != 0 && w_data.size() > aw_queue[0].len) begin
        automatic fk_tb_wr_burst aw = aw_queue.pop_front();
        for (int i = 0; i <= int'(aw.len); i++) begin
          automatic host_beat_t data = w_data.pop_front();
          automatic bit [15:0] strb = w_strb.pop_front();
          automatic bit last = w_last.pop_front();
          automatic host_beat_t line = peek(aw.addr + 16 * i);
          if (last != (i == int'(aw.len))) begin
            $error("host model: WLAST on beat %0d of a %0d-beat burst at 0x%0h", i, aw.len + 1, aw.addr);
          end
          for (int k = 0; k < 16; k++) begin
            if (strb[k]) line[8*k+:8] = data[8*k+:8];
          end
          if (aw.resp == AxiOkay) poke(aw.addr + 16 * i, line);
        end
        aw.due = cycle + $urandom_range(min_latency, max_latency);
        if (aw.addr >= wr_delay_lo && aw.addr < wr_delay_hi) aw.due += wr_delay;
        b_queue.push_back(aw);
        write_bursts++;
      end

      if (bvalid_o && bready_i) bvalid_o <= 1'b0;
      if (!bvalid_o || bready_i) begin
        automatic int pick = -1;
        for (int i = 0; i < b_queue.size(); i++) begin
          automatic bit older_same_id = 1'b0;
          for (int j = 0; j < i; j++) begin
            if (b_queue[j].id == b_queue[i].id) older_same_id = 1'b1;
          end
          if (b_queue[i].due <= cycle && !older_same_id) begin
            pick = i;
            break;
          end
        end
        if (pick >= 0) begin
          bvalid_o <= 1'b1;
          bid_o <= HostIdW'(b_queue[pick].id);
          bresp_o <= 2'(b_queue[pick].resp);
          b_queue.delete(pick);
        end else begin
          bvalid_o <= 1'b0;
        end
      end
    end
  end

endmodule
