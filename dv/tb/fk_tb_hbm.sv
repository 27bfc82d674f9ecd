// HBM subordinate model
module fk_tb_hbm
  import fk_pkg::*;
  import fk_tb_pkg::*;
#(
    parameter int unsigned NumPorts = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [NumPorts-1:0]               arvalid_i,
    output logic [NumPorts-1:0]               arready_o,
    input  logic [NumPorts-1:0][  HbmIdW-1:0] arid_i,
    input  logic [NumPorts-1:0][HbmAddrW-1:0] araddr_i,
    input  logic [NumPorts-1:0][         7:0] arlen_i,
    output logic [NumPorts-1:0]               rvalid_o,
    input  logic [NumPorts-1:0]               rready_i,
    output logic [NumPorts-1:0][  HbmIdW-1:0] rid_o,
    output logic [NumPorts-1:0][HbmDataW-1:0] rdata_o,
    output logic [NumPorts-1:0][         1:0] rresp_o,
    output logic [NumPorts-1:0]               rlast_o,

    input  logic                awvalid_i,
    output logic                awready_o,
    input  logic [  HbmIdW-1:0] awid_i,
    input  logic [HbmAddrW-1:0] awaddr_i,
    input  logic [         7:0] awlen_i,
    input  logic                wvalid_i,
    output logic                wready_o,
    input  logic [HbmDataW-1:0] wdata_i,
    input  logic [HbmStrbW-1:0] wstrb_i,
    input  logic                wlast_i,
    output logic                bvalid_o,
    input  logic                bready_i,
    output logic [  HbmIdW-1:0] bid_o,
    output logic [         1:0] bresp_o
);

  // sparse memory of 64-byte lines, and unwritten lines read as a fixed pattern
  beat_t mem[longint unsigned];

  // settings
  bit random_latency;
  int unsigned fixed_latency = 200;
  int unsigned min_latency = 20;
  int unsigned max_latency = 300;
  int unsigned ar_ready_percent = 100;
  int unsigned aw_ready_percent = 100;
  int unsigned w_ready_percent = 100;
  int unsigned write_latency = 40;
  bit reorder;
  bit interleave;
  bit single_first;

  // read error window: bursts starting inside it answer SLVERR
  longint unsigned rd_err_lo;
  longint unsigned rd_err_hi;
  int unsigned rd_err_count;
  longint unsigned wr_err_lo;
  longint unsigned wr_err_hi;
  int unsigned wr_err_count;

  // extra delay for reads inside a window
  longint unsigned delay_lo;
  longint unsigned delay_hi;
  int unsigned delay_cycles;

  // extra delay for write responses inside a window, and responses held until the testbench sets their due cycle
  localparam longint unsigned HeldDue = 64'hffff_ffff_ffff_ffff;
  longint unsigned wr_delay_lo;
  longint unsigned wr_delay_hi;
  int unsigned wr_delay_cycles;
  longint unsigned hold_lo;
  longint unsigned hold_hi;
  // AWREADY and WREADY low in these cycles of the model's count, both bounds included
  longint unsigned aw_stall_lo;
  longint unsigned aw_stall_hi;
  longint unsigned w_stall_lo;
  longint unsigned w_stall_hi;

  // statistics
  longint unsigned cycle;
  longint unsigned read_beats;
  longint unsigned window_lo;
  longint unsigned window_hi;
  longint unsigned window_beats;
  longint unsigned window_bursts;
  longint unsigned page_beats[int];
  longint unsigned kv_base;
  int unsigned kv_heads = 1;
  longint unsigned kv_pages;
  longint unsigned write_bursts;
  longint unsigned read_errors;
  longint unsigned write_errors;
  longint unsigned ar_count;
  longint unsigned written_at[longint unsigned];

  fk_tb_rd_sched rd_sched[NumPorts];
  fk_tb_rd_burst rd_cur[NumPorts];
  fk_tb_wr_burst aw_queue[$];
  beat_t w_data[$];
  bit [HbmStrbW-1:0] w_strb[$];
  bit w_last[$];
  fk_tb_wr_burst b_queue[$];

  initial begin
    for (int p = 0; p < NumPorts; p++) begin
      rd_sched[p] = new;
    end
  end

  function automatic beat_t peek(longint unsigned addr);
    /*verilator no_inline_task*/
    longint unsigned key = addr >> 6;
    if (mem.exists(key)) return mem[key];
    return chunk_pattern(32'(key) ^ 32'(key >> 32));
  endfunction

  function automatic void poke(longint unsigned addr, beat_t data, bit [63:0] strb);
    /*verilator no_inline_task*/
    longint unsigned key = addr >> 6;
    beat_t line = peek(addr);
    for (int i = 0; i < 64; i++) begin
      if (strb[i]) line[8*i+:8] = data[8*i+:8];
    end
    mem[key] = line;
  endfunction

  function automatic void poke16(longint unsigned addr, bit [15:0] value);
    /*verilator no_inline_task*/
    beat_t data = '0;
    bit [63:0] strb = '0;
    int unsigned byte_index = int'(addr & 63);
    data[8*byte_index+:16] = value;
    strb[byte_index+:2] = 2'b11;
    poke(addr & ~longint'(63), data, strb);
  endfunction

  function automatic bit [15:0] peek16(longint unsigned addr);
    /*verilator no_inline_task*/
    beat_t line = peek(addr);
    int unsigned byte_index = int'(addr & 63);
    return line[8*byte_index+:16];
  endfunction

  function automatic void clear_memory();
    mem.delete();
  endfunction

  function automatic void clear_stats(longint unsigned kv_lo, longint unsigned kv_hi);
    window_lo = kv_lo;
    window_hi = kv_hi;
    window_beats = 0;
    window_bursts = 0;
    read_beats = 0;
    page_beats.delete();
  endfunction

  function automatic void set_kv_geometry(longint unsigned base, int unsigned heads, longint unsigned pages);
    kv_base  = base;
    kv_heads = heads;
    kv_pages = pages;
  endfunction

  function automatic void set_latency(bit random, int unsigned fixed, int unsigned lo, int unsigned hi);
    random_latency = random;
    fixed_latency = fixed;
    min_latency = lo;
    max_latency = hi;
  endfunction

  function automatic void set_ordering(bit reorder_across_ids, bit interleave_ids);
    reorder = reorder_across_ids;
    interleave = interleave_ids;
  endfunction

  // single-beat reads that are due go ahead of bursts, between two beats of a burst if need be
  function automatic void set_single_first(bit on);
    single_first = on;
  endfunction

  function automatic void set_backpressure(int unsigned ar, int unsigned aw, int unsigned w);
    ar_ready_percent = ar;
    aw_ready_percent = aw;
    w_ready_percent  = w;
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

  function automatic void delay_reads(longint unsigned lo, longint unsigned hi, int unsigned cycles);
    delay_lo = lo;
    delay_hi = hi;
    delay_cycles = cycles;
  endfunction

  function automatic void delay_writes(longint unsigned lo, longint unsigned hi, int unsigned cycles);
    wr_delay_lo = lo;
    wr_delay_hi = hi;
    wr_delay_cycles = cycles;
  endfunction

  function automatic void hold_writes(longint unsigned lo, longint unsigned hi);
    hold_lo = lo;
    hold_hi = hi;
  endfunction

  function automatic void stall_writes(longint unsigned aw_lo, longint unsigned aw_hi, longint unsigned w_lo,
                                       longint unsigned w_hi);
    aw_stall_lo = aw_lo;
    aw_stall_hi = aw_hi;
    w_stall_lo  = w_lo;
    w_stall_hi  = w_hi;
  endfunction

  function automatic int unsigned latency();
    if (random_latency) return $urandom_range(min_latency, max_latency);
    return fixed_latency;
  endfunction

  function automatic bit chance(int unsigned percent);
    return percent >= 100 || $urandom_range(0, 99) < percent;
  endfunction

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
  end

  // read ports
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        arready_o[p] <= 1'b0;
        rvalid_o[p] <= 1'b0;
        rlast_o[p] <= 1'b0;
        rid_o[p] <= '0;
        rdata_o[p] <= '0;
        rresp_o[p] <= '0;
        if (rd_sched[p] != null) rd_sched[p].clear();
        rd_cur[p] = null;
      end else begin
        // address accepted
        if (arvalid_i[p] && arready_o[p]) begin
          automatic longint unsigned addr = longint'(araddr_i[p]);
          automatic int unsigned resp = AxiOkay;
          automatic longint unsigned due = cycle + latency();
          if (rd_err_count != 0 && addr >= rd_err_lo && addr < rd_err_hi) begin
            resp = AxiSlverr;
            rd_err_count--;
            read_errors++;
          end
          if (delay_cycles != 0 && addr >= delay_lo && addr < delay_hi) due += delay_cycles;
          rd_sched[p].push(int'(arid_i[p]), addr, int'(arlen_i[p]), due, resp);
          ar_count++;
          if (addr >= window_lo && addr < window_hi) window_bursts++;
        end
        arready_o[p] <= chance(ar_ready_percent);

        // data beat accepted
        if (rvalid_o[p] && rready_i[p]) begin
          automatic longint unsigned addr = rd_cur[p].addr + 64 * rd_cur[p].beat;
          read_beats++;
          if (addr >= window_lo && addr < window_hi) begin
            automatic longint unsigned page = (addr - kv_base) / (longint'(PageHeadBytes) * kv_heads);
            window_beats++;
            if (page_beats.exists(int'(page))) page_beats[int'(page)]++;
            else page_beats[int'(page)] = 1;
          end
          rd_sched[p].advance(rd_cur[p]);
          rd_cur[p] = null;
        end

        // next beat
        if (!rvalid_o[p] || rready_i[p]) begin
          automatic fk_tb_rd_burst b;
          rd_sched[p].reorder = reorder;
          rd_sched[p].interleave = interleave;
          rd_sched[p].single_first = single_first;
          b = rd_sched[p].pick(cycle);
          if (b != null) begin
            rd_cur[p] = b;
            rvalid_o[p] <= 1'b1;
            rid_o[p] <= HbmIdW'(b.id);
            rdata_o[p] <= peek(b.addr + 64 * b.beat);
            rresp_o[p] <= 2'(b.resp);
            rlast_o[p] <= (b.beat == b.len);
          end else begin
            rvalid_o[p] <= 1'b0;
            rlast_o[p]  <= 1'b0;
          end
        end
      end
    end
  end

  // write port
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
          write_errors++;
        end
        aw_queue.push_back(aw);
      end
      if (wvalid_i && wready_o) begin
        w_data.push_back(wdata_i);
        w_strb.push_back(wstrb_i);
        w_last.push_back(wlast_i);
      end
      // the ready given here holds in the next cycle
      awready_o <= chance(aw_ready_percent) && !(cycle + 1 >= aw_stall_lo && cycle + 1 <= aw_stall_hi);
      wready_o  <= chance(w_ready_percent) && !(cycle + 1 >= w_stall_lo && cycle + 1 <= w_stall_hi);

      // a burst with all its beats is written
      if (aw_queue.size() != 0 && w_data.size() > aw_queue[0].len) begin
        automatic fk_tb_wr_burst aw = aw_queue.pop_front();
        for (int i = 0; i <= int'(aw.len); i++) begin
          automatic beat_t data = w_data.pop_front();
          automatic bit [63:0] strb = w_strb.pop_front();
          automatic bit last = w_last.pop_front();
          if (last != (i == int'(aw.len))) begin
            $error("hbm model: WLAST on beat %0d of a %0d-beat burst at 0x%0h", i, aw.len + 1, aw.addr);
          end
          if (aw.resp == AxiOkay) poke(aw.addr + 64 * i, data, strb);
          written_at[(aw.addr+64*i)>>6] = cycle;
        end
        aw.due = cycle + write_latency;
        if (wr_delay_cycles != 0 && aw.addr >= wr_delay_lo && aw.addr < wr_delay_hi) aw.due += wr_delay_cycles;
        if (aw.addr >= hold_lo && aw.addr < hold_hi) aw.due = HeldDue;
        b_queue.push_back(aw);
        write_bursts++;
      end

      // write responses, in order per ID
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
            if (!reorder || $urandom_range(0, 1) == 0) break;
          end
        end
        if (pick >= 0) begin
          bvalid_o <= 1'b1;
          bid_o <= HbmIdW'(b_queue[pick].id);
          bresp_o <= 2'(b_queue[pick].resp);
          b_queue[pick].answered = cycle;
          b_queue.delete(pick);
        end else begin
          bvalid_o <= 1'b0;
        end
      end
    end
  end

endmodule
