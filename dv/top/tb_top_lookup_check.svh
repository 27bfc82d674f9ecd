// lookup slot cycles at the ports: verify reads, header and block-table entry writes, host reads

// The ports do not show T0, the table read of slot 0 that begins a period, so the check keeps every T0
// sequence that all events since reset fit. The first verify read allows 16 of them (its slot is unknown),
// each one then runs on by the VERIFY_WAIT written over the APB, and an event that no sequence fits is a
// fault. Each event is also tied to its own slot: a header write or a read of block 2 or later needs the
// slot's last verify read in the period before, or earlier when that read's data came late. A period counts
// as reserved when a verify read falls in it or in the period before. Cycles are exact only while the ports
// are ready, so an event is checked only after two periods in which its port held nothing back.

bit lookup_check_on = 1'b1;
bit lookup_check_trace;

initial lookup_check_trace = $test$plusargs("lookup_check_trace");
int unsigned lookup_check_faults;
longint unsigned lookup_check_count[string];

typedef struct {
  longint start;
  longint prev_start;
  longint length;
  longint slot_verify[16];
} lookup_phase_t;

typedef struct {
  longint cycle;
  longint addr;
  int unsigned len;
  int unsigned kind;
} lookup_write_t;

typedef struct {
  longint cycle;
  int unsigned len;
} lookup_read_t;

localparam int unsigned LookupWriteOther = 0;
localparam int unsigned LookupWriteHeader = 1;
localparam int unsigned LookupWriteEntry = 2;

// VERIFY_WAIT from the cycle after its write on
longint lk_vw_from[$];
int unsigned lk_vw_value[$];

lookup_phase_t lk_phases[$];
bit lk_open;
longint lk_verify[$];
bit lk_verify_late[longint];
longint lk_verify_open[int][$];
lookup_write_t lk_writes[$];
lookup_read_t lk_host_reads[$];

// cycles that a port held something back
longint lk_write_stall;
longint lk_host_stall;
longint lk_read_stall;

// first cycles of presented requests, and W beats by the count of their AW
bit lk_aw_waiting;
longint lk_aw_first;
bit lk_host_waiting;
longint lk_host_first;
bit [NumLanes-1:0] lk_ar_waiting;
longint lk_ar_first[NumLanes];
longint lk_aw_count;
longint lk_w_count;
longint lk_aw_cycle[longint];
int unsigned lk_aw_kind[longint];
longint lk_w_first[longint];

function automatic void lookup_fault(string text);
  lookup_check_faults++;
  if (lookup_check_faults <= 8) fail(text);
  else errors++;
endfunction

function automatic void lookup_count(string name);
  if (lookup_check_count.exists(name)) lookup_check_count[name]++;
  else lookup_check_count[name] = 1;
endfunction

function automatic int unsigned lookup_vw_at(longint cycle);
  int unsigned value = 256;
  foreach (lk_vw_from[i]) if (lk_vw_from[i] <= cycle) value = lk_vw_value[i];
  return value;
endfunction

function automatic longint lookup_window_end(longint length);
  int unsigned scale = (length < 144) ? 1 : (length < 256) ? 2 : 4;
  return length - 40 * scale + 1;
endfunction

// the slot's last verify read came in the period before, or earlier with its data late
// the slot's last verify read came in the period before, or earlier with its data late; a verify read held
// behind another read on its lane may be presented past its cycle, so the test needs two quiet periods
function automatic bit lookup_slot_stepped(lookup_phase_t ph, longint slot);
  longint last = ph.slot_verify[slot];
  if (lk_read_stall >= ph.prev_start - ph.length) return 1'b1;
  if (last < 0 || last >= ph.start) return 1'b0;
  return last >= ph.prev_start || lk_verify_late.exists(last);
endfunction

// offset of a cycle in the candidate's current period, or in the one before for a cycle ahead of it
function automatic longint lookup_offset(lookup_phase_t ph, longint cycle);
  return (cycle >= ph.start) ? cycle - ph.start : cycle - ph.prev_start;
endfunction

// Each test gives the reason for a candidate that the event does not fit, or an empty string.
function automatic string lookup_fit_verify(lookup_phase_t ph, longint cycle);
  longint offset = lookup_offset(ph, cycle - 6);
  if (offset < 0 || offset > 30 || offset % 2 != 0) return $sformatf("verify read at T0 + %0d", offset + 6);
  return "";
endfunction

function automatic string lookup_fit_header(lookup_phase_t ph, longint cycle);
  longint offset = cycle - ph.start;
  longint slot = (offset - 4) / 2;
  if (offset < 4 || offset > 34 || offset % 2 != 0) return $sformatf("header write at T0 + %0d", offset);
  if (!lookup_slot_stepped(ph, slot)) begin
    return $sformatf("header write at T0 + %0d, the header cycle of slot %0d, whose last verify read (cycle %0d) was not in the period before",
                     offset, slot, ph.slot_verify[slot]);
  end
  return "";
endfunction

function automatic string lookup_fit_host(lookup_phase_t ph, longint cycle, int unsigned len);
  longint offset = cycle - ph.start;
  longint slot = (offset - 3) / 2;
  if (offset >= 34 && offset <= lookup_window_end(ph.length)) return "";
  if (len == 1) return $sformatf("descriptor read at T0 + %0d, outside the open window", offset);
  if (offset < 3 || offset > 33 || offset % 2 == 0) begin
    return $sformatf("token-block read at T0 + %0d, neither an owned cycle nor in the open window", offset);
  end
  if (!lookup_slot_stepped(ph, slot)) begin
    return $sformatf("token-block read at T0 + %0d, the owned cycle of slot %0d, whose last verify read (cycle %0d) was not in the period before",
                     offset, slot, ph.slot_verify[slot]);
  end
  return "";
endfunction

// a period that has just ended, if it was reserved: only lookup writes on AW from T0 + 2 to T0 + 66, at their
// cycles, and every other burst ends before T0 + 2; window counts of descriptor and token-block reads
function automatic string lookup_fit_period(lookup_phase_t ph);
  longint finish = ph.start + ph.length;
  int unsigned descriptors = 0;
  int unsigned blocks = 0;
  int unsigned scale = (ph.length < 144) ? 1 : (ph.length < 256) ? 2 : 4;
  bit reserved = 1'b0;
  foreach (lk_verify[i]) if (lk_verify[i] >= ph.prev_start && lk_verify[i] < finish) reserved = 1'b1;
  foreach (lk_host_reads[i]) begin
    longint offset = lk_host_reads[i].cycle - ph.start;
    if (offset >= 34 && offset <= lookup_window_end(ph.length)) begin
      if (lk_host_reads[i].len == 1) descriptors++;
      else blocks++;
    end
  end
  if (descriptors > 4 * scale) return $sformatf("%0d descriptor reads in one open window", descriptors);
  if (blocks > 8 * scale) return $sformatf("%0d token-block reads in one open window", blocks);
  if (!reserved || lk_write_stall >= ph.prev_start - 1) return "";
  foreach (lk_writes[i]) begin
    longint offset = lk_writes[i].cycle - ph.start;
    if (lk_writes[i].cycle >= ph.prev_start + 67 && offset <= 1 && offset + longint'(lk_writes[i].len) + 1 > 2) begin
      return $sformatf("a burst of %0d beats presented at T0 %s %0d, which ends in the reserved cycles", lk_writes[i].len + 1,
                       offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);
    end
    if (offset >= 2 && offset <= 66) begin
      if (lk_writes[i].kind == LookupWriteEntry && (offset < 36 || offset % 2 != 0)) begin
        return $sformatf("block-table write at T0 + %0d in the reserved cycles, not in an entry cycle", offset);
      end
      if (lk_writes[i].kind == LookupWriteOther) begin
        return $sformatf("write of %0d beats at 0x%0h presented at T0 + %0d, in the reserved cycles", lk_writes[i].len + 1,
                         lk_writes[i].addr, offset);
      end
    end
  end
  return "";
endfunction

// keeps the candidates that the event fits; a fault once none is left, and a fresh start at the next verify read
task automatic lookup_filter(int unsigned kind, longint cycle, int unsigned len, string what);
  lookup_phase_t kept[$];
  string reason = "";
  foreach (lk_phases[i]) begin
    string why;
    if (kind == 3 && lk_phases[i].start + lk_phases[i].length != cycle) begin
      kept.push_back(lk_phases[i]);
      continue;
    end
    // a verify read outside the exact cycles still marks its slot where it fits, and removes no candidate
    if (kind == 4) begin
      if (lookup_fit_verify(lk_phases[i], cycle) == "") begin
        lk_phases[i].slot_verify[lookup_offset(lk_phases[i], cycle - 6) / 2] = cycle;
      end
      kept.push_back(lk_phases[i]);
      continue;
    end
    case (kind)
      0: why = lookup_fit_verify(lk_phases[i], cycle);
      1: why = lookup_fit_header(lk_phases[i], cycle);
      2: why = lookup_fit_host(lk_phases[i], cycle, len);
      default: why = lookup_fit_period(lk_phases[i]);
    endcase
    if (why == "") begin
      if (kind == 0) lk_phases[i].slot_verify[lookup_offset(lk_phases[i], cycle - 6) / 2] = cycle;
      kept.push_back(lk_phases[i]);
    end else if (reason == "") begin
      reason = why;
    end
  end
  lookup_count(what);
  if (kept.size() == 0 && lk_phases.size() != 0) begin
    lookup_fault($sformatf("lookup check: %s at cycle %0d fits no period phase left (%0d before it), first reason: %s", what,
                           cycle, lk_phases.size(), reason));
    lk_open = 1'b0;
  end
  lk_phases = kept;
endtask

task automatic lookup_open(longint verify_cycle);
  lk_phases.delete();
  for (int slot = 0; slot < 16; slot++) begin
    lookup_phase_t ph;
    ph.start = verify_cycle - 6 - 2 * slot;
    ph.length = step_period(lookup_vw_at(ph.start));
    ph.prev_start = ph.start - step_period(lookup_vw_at(ph.start - 1));
    foreach (ph.slot_verify[c]) ph.slot_verify[c] = -1;
    lk_phases.push_back(ph);
  end
  lk_open = 1'b1;
endtask

always @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    lk_phases.delete();
    lk_open = 1'b0;
    lk_verify.delete();
    lk_verify_late.delete();
    lk_verify_open.delete();
    lk_writes.delete();
    lk_host_reads.delete();
    lk_write_stall = 0;
    lk_host_stall = 0;
    lk_read_stall = 0;
    lk_aw_waiting = 1'b0;
    lk_host_waiting = 1'b0;
    lk_ar_waiting = '0;
    lk_aw_count = 0;
    lk_w_count = 0;
    lk_aw_cycle.delete();
    lk_aw_kind.delete();
    lk_w_first.delete();
  end else if (lookup_check_on) begin
    automatic longint now = longint'(port_cycle);
    automatic longint quiet = 2 * longint'(step_period(lookup_vw_at(now)));

    // candidates that begin a period here; the period that ends is checked as a whole first
    if (lk_open) begin
      automatic bit ending = 1'b0;
      foreach (lk_phases[i]) if (lk_phases[i].start + lk_phases[i].length == now) ending = 1'b1;
      if (ending) lookup_filter(3, now, 0, "periods");
      foreach (lk_phases[i]) begin
        if (lk_phases[i].start + lk_phases[i].length == now) begin
          lk_phases[i].prev_start = lk_phases[i].start;
          lk_phases[i].start = now;
          lk_phases[i].length = step_period(lookup_vw_at(now));
        end
      end
    end

    // verify reads
    for (int lane = 0; lane < int'(NumLanes); lane++) begin
      if (hbm_rd_arvalid[lane] && !hbm_rd_arready[lane]) lk_read_stall = now;
      if (hbm_rd_arvalid[lane] && !lk_ar_waiting[lane]) lk_ar_first[lane] = now;
      lk_ar_waiting[lane] = hbm_rd_arvalid[lane] && !hbm_rd_arready[lane];
      // reads of one ID return in order; a verify read is one beat
      if (hbm_rd_rvalid[lane] && hbm_rd_rready[lane] && hbm_rd_rlast[lane] &&
          lk_verify_open.exists(lane * 256 + int'(hbm_rd_rid[lane])) &&
          lk_verify_open[lane*256+int'(hbm_rd_rid[lane])].size() != 0) begin
        automatic longint issued = lk_verify_open[lane*256+int'(hbm_rd_rid[lane])].pop_front();
        if (issued >= 0 && now - issued > longint'(acting_wait(lookup_vw_at(issued - 6))) - 21) begin
          lk_verify_late[issued] = 1'b1;
        end
      end
      if (hbm_rd_arvalid[lane] && hbm_rd_arready[lane]) begin
        automatic bit verify = hbm_rd_arlen[lane] == 8'd0 && is_hdr_addr(longint'(hbm_rd_araddr[lane])) &&
            (longint'(hbm_rd_araddr[lane]) - HdrBase) % HeaderBytes == 0;
        lk_verify_open[lane*256+int'(hbm_rd_arid[lane])].push_back(verify ? lk_ar_first[lane] : -1);
      end
      if (hbm_rd_arvalid[lane] && hbm_rd_arready[lane] && hbm_rd_arlen[lane] == 8'd0 &&
          is_hdr_addr(longint'(hbm_rd_araddr[lane])) && (longint'(hbm_rd_araddr[lane]) - HdrBase) % HeaderBytes == 0) begin
        lk_verify.push_back(lk_ar_first[lane]);
        if (lookup_check_trace) $display("lookup check: verify read at %0d, 0x%0h", lk_ar_first[lane], hbm_rd_araddr[lane]);
        if (!lk_open) lookup_open(lk_ar_first[lane]);
        if (lk_ar_first[lane] > lk_read_stall + quiet) lookup_filter(0, lk_ar_first[lane], 0, "verify reads");
        else lookup_filter(4, lk_ar_first[lane], 0, "verify reads outside exact cycles");
      end
    end

    // HBM writes: the first cycle each AW is presented, and its first W beat
    if ((hbm_wr_awvalid && !hbm_wr_awready) || (hbm_wr_wvalid && !hbm_wr_wready)) lk_write_stall = now;
    if (hbm_wr_awvalid && !lk_aw_waiting) lk_aw_first = now;
    lk_aw_waiting = hbm_wr_awvalid && !hbm_wr_awready;
    if (hbm_wr_awvalid && hbm_wr_awready) begin
      automatic lookup_write_t write;
      automatic longint addr = longint'(hbm_wr_awaddr);
      write.cycle = lk_aw_first;
      write.addr = addr;
      write.len = int'(hbm_wr_awlen);
      write.kind = LookupWriteOther;
      if (hbm_wr_awlen == 8'd0 && is_hdr_addr(addr) && (addr - HdrBase) % HeaderBytes == 0) write.kind = LookupWriteHeader;
      if (hbm_wr_awlen == 8'd0 && is_bt_addr(addr)) write.kind = LookupWriteEntry;
      lk_writes.push_back(write);
      if (lookup_check_trace) begin
        $display("lookup check: AW at %0d, taken at %0d, 0x%0h, %0d beats", write.cycle, now, addr, write.len + 1);
      end
      lk_aw_cycle[lk_aw_count] = write.cycle;
      lk_aw_kind[lk_aw_count] = write.kind;
      if (write.kind == LookupWriteHeader && lk_open && write.cycle > lk_write_stall + quiet) begin
        lookup_filter(1, write.cycle, 0, "header writes");
      end
      lk_aw_count++;
    end
    if (hbm_wr_wvalid && hbm_wr_wready) begin
      if (!lk_w_first.exists(lk_w_count)) lk_w_first[lk_w_count] = now;
      if (hbm_wr_wlast) lk_w_count++;
    end

    // a lookup write's W beat follows its AW by one cycle
    foreach (lk_aw_cycle[k]) begin
      if (lk_w_first.exists(k)) begin
        if (lk_aw_kind[k] != LookupWriteOther && lk_aw_cycle[k] > lk_write_stall + quiet) begin
          lookup_count("lookup W beats");
          if (lk_w_first[k] != lk_aw_cycle[k] + 1) begin
            lookup_fault($sformatf("lookup check: %s write presented on AW at cycle %0d has its W beat taken at cycle %0d, not in the next cycle",
                                   lk_aw_kind[k] == LookupWriteHeader ? "header" : "block-table", lk_aw_cycle[k],
                                   lk_w_first[k]));
          end
        end
        lk_aw_cycle.delete(k);
        lk_aw_kind.delete(k);
        lk_w_first.delete(k);
      end
    end

    // host reads
    if (host_arvalid && !host_arready) lk_host_stall = now;
    if (host_arvalid && !lk_host_waiting) lk_host_first = now;
    lk_host_waiting = host_arvalid && !host_arready;
    if (host_arvalid && host_arready) begin
      automatic lookup_read_t read;
      read.cycle = lk_host_first;
      read.len = int'(host_arlen);
      if (read.len == 1 || read.len == 3) begin
        lk_host_reads.push_back(read);
        if (lookup_check_trace) $display("lookup check: host read at %0d, 0x%0h, %0d beats", read.cycle, host_araddr, read.len + 1);
        if (lk_open && read.cycle > lk_host_stall + quiet) begin
          lookup_filter(2, read.cycle, read.len, read.len == 1 ? "descriptor reads" : "token-block reads");
        end
      end
    end

    // three periods of the longest length are kept
    while (lk_verify.size() != 0 && lk_verify[0] < now - 3100) void'(lk_verify.pop_front());
    while (lk_writes.size() != 0 && lk_writes[0].cycle < now - 3100) void'(lk_writes.pop_front());
    while (lk_host_reads.size() != 0 && lk_host_reads[0].cycle < now - 3100) void'(lk_host_reads.pop_front());
  end
end

// VERIFY_WAIT writes, and its reset value from the end of reset
always @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    lk_vw_from.delete();
    lk_vw_value.delete();
  end else if (psel && penable && pready && pwrite && !pslverr && paddr == RegVerifyWait) begin
    lk_vw_from.push_back(longint'(port_cycle) + 1);
    lk_vw_value.push_back(int'(pwdata[9:0]));
  end
end

function automatic void lookup_check_report();
  string text = "";
  foreach (lookup_check_count[name]) text = {text, $sformatf(", %0d %s", lookup_check_count[name], name)};
  $display("lookup check: %0d period phases left%s, %0d faults", lk_phases.size(), text, lookup_check_faults);
endfunction
