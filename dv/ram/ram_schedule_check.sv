module ram_schedule_check #(
    parameter  int unsigned Period      = 44,
    // slots whose acquire may fail in one period (a read with no write, then an allocation)
    parameter  int unsigned MaxFailing  = 16,
    parameter  int unsigned Periods     = 400,
    parameter  int unsigned BufferDepth = 24,
    parameter  int unsigned Bound       = 16,
    localparam int unsigned Width       = 16,
    localparam int unsigned Depth       = 4096,
    localparam int unsigned Banks       = 8,
    localparam int unsigned HoldParked  = 2,
    localparam int unsigned Slots       = 16,
    localparam int unsigned RetryGap    = 7,
    localparam int unsigned WriteLag    = 2,
    localparam int unsigned AddrW       = $clog2(Depth),
    localparam int unsigned LevelW      = $clog2(BufferDepth + 1)
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o
);

  typedef enum int unsigned {
    SlotIdle,
    SlotHit,
    SlotInsert,
    SlotFail
  } slot_kind_e;

  // one access: a read, a write two cycles later, or both
  typedef struct {
    bit read;
    bit write;
    logic [AddrW-1:0] address;
  } access_t;

  // reset asserted by an edge before the first clock, as an asynchronous reset acts in silicon
  logic rst_n = 1'b1;
  initial #100ps rst_n = 1'b0;
  logic we = 1'b0;
  logic [AddrW-1:0] waddr = '0;
  logic [Width-1:0] wdata = '0;
  logic re = 1'b0;
  logic [AddrW-1:0] raddr = '0;
  logic [Width-1:0] rdata;
  logic [LevelW-1:0] level;

  fk_ram_1r1w_banked #(
      .Width      (Width),
      .Depth      (Depth),
      .Banks      (Banks),
      .BufferDepth(BufferDepth)
  ) dut (
      .clk_i,
      .rst_ni (rst_n),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .level_o(level)
  );

  // reference
  logic [Width-1:0] memory[Depth];
  logic [Width-1:0] expected;
  logic checking = 1'b0;
  logic done = 1'b0;
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned peak = 0;
  int unsigned held_cycles = 0;
  logic hold_q;

  // step accesses by cycle, and the writes that follow reads
  access_t steps[int unsigned];
  logic [AddrW-1:0] write_queue[int unsigned];

  function automatic logic [AddrW-1:0] bank0_word();
    return AddrW'($urandom_range(Depth / Banks - 1) * Banks);
  endfunction

  function automatic logic [AddrW-1:0] other_word();
    if ($urandom_range(9) == 0) begin
      return AddrW'($urandom_range(Depth - 1));
    end
    return bank0_word();
  endfunction

  // Each of the 16 lookup slots has a main step and a retry step RetryGap cycles later in every
  // period, and every step falls on bank 0.
  task automatic plan_period(int unsigned base);
    int unsigned failing;
    failing = 0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      slot_kind_e kind;
      int unsigned main_cycle;
      logic [AddrW-1:0] page;
      kind = slot_kind_e'($urandom_range(3));
      if ($urandom_range(3) != 0) begin
        kind = ($urandom_range(1) == 0) ? SlotInsert : SlotFail;
      end
      if (kind == SlotFail && failing == MaxFailing) begin
        kind = SlotInsert;
      end
      main_cycle = base + 2 * slot;
      page = bank0_word();
      unique case (kind)
        SlotHit: steps[main_cycle] = '{read: 1, write: 1, address: page};
        SlotInsert: begin
          // the insert of a page allocated by the main step skips its read
          steps[main_cycle] = '{read: 1, write: 1, address: page};
          steps[main_cycle+RetryGap] = '{read: 0, write: 1, address: page};
        end
        SlotFail: begin
          failing++;
          steps[main_cycle] = '{read: 1, write: 0, address: page};
          steps[main_cycle+RetryGap] = '{read: 1, write: 1, address: bank0_word()};
        end
        default: ;
      endcase
    end
  endtask

  initial begin
    for (int unsigned period = 0; period < Periods; period++) begin
      plan_period(Depth + 8 + period * Period);
    end
  end

  // other traffic takes the cycles without a step and waits while the level is above HoldParked
  always @(posedge clk_i) begin
    access_t now;
    bit step_now;

    // output of the previous cycle
    if (checking && rdata !== expected) begin
      errors <= errors + 1;
      if (errors < 10) begin
        $error("%m: cycle %0d read data %h, expected %h", cycle, rdata, expected);
      end
    end
    if (rst_n && level > peak) begin
      peak <= level;
    end
    if (rst_n && level > Bound) begin
      errors <= errors + 1;
      $error("%m: cycle %0d, %0d words parked, above the bound of %0d", cycle, level, Bound);
    end

    if (we) begin
      memory[waddr] <= wdata;
    end
    if (re) begin
      expected <= memory[raddr];
      checking <= 1'b1;
    end
    hold_q = level > LevelW'(HoldParked);

    // next requests: fill every word, then the schedule
    cycle <= cycle + 1;
    rst_n <= 1'b1;
    we <= 1'b0;
    re <= 1'b0;
    if (cycle < Depth) begin
      we <= 1'b1;
      waddr <= AddrW'(cycle);
      wdata <= Width'($urandom());
    end else if (cycle < Depth + 8 + Periods * Period + 64) begin
      step_now = steps.exists(cycle + 1);
      now = '{read: 0, write: 0, address: '0};
      if (step_now) begin
        now = steps[cycle+1];
      end
      if (!step_now && !hold_q && cycle + 1 < Depth + 8 + Periods * Period) begin
        now = '{read: 1, write: 1, address: other_word()};
      end
      if (!step_now && hold_q) begin
        held_cycles <= held_cycles + 1;
      end
      re <= now.read;
      raddr <= now.address;
      if (now.write) begin
        write_queue[cycle+1+WriteLag] = now.address;
      end
      if (write_queue.exists(cycle + 1)) begin
        we <= 1'b1;
        waddr <= write_queue[cycle+1];
        wdata <= Width'($urandom());
        write_queue.delete(cycle + 1);
      end
    end else begin
      done <= 1'b1;
      if (!done) begin
        $display("%m: period %0d, %0d failing slots at most: at most %0d writes parked, %0d held",
                 Period, MaxFailing, peak, held_cycles);
      end
    end
  end

  assign done_o   = done;
  assign errors_o = errors;

endmodule
