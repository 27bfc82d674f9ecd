`include "fk_assert.svh"

module fk_ram_1r1w #(
    parameter  int unsigned Width = 64,
    parameter  int unsigned Depth = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  // macro shapes
  // a one-bit array folds 64 words into a line, so its macros are filled
  localparam int unsigned MaxFoldLog = 6;
  localparam int unsigned File128x64 = 0;
  localparam int unsigned File64x64 = 1;
  localparam int unsigned File32x46 = 2;
  localparam int unsigned NumShapes = File32x46 + 1;

  function automatic int unsigned shape_depth(int unsigned shape);
    case (shape)
      File128x64: return 128;
      File64x64:  return 64;
      default:    return 32;
    endcase
  endfunction

  function automatic int unsigned shape_width(int unsigned shape);
    case (shape)
      File32x46: return 46;
      default:   return 64;
    endcase
  endfunction

  // area in um2 with the 2 um placement halo on every side, so small macros pay for their spacing
  function automatic int unsigned shape_area(int unsigned shape);
    case (shape)
      File128x64: return 465;
      File64x64:  return 396;
      default:    return 210;
    endcase
  endfunction

  // a folded line holds 2**fold words side by side, written through the bit mask
  function automatic int unsigned shape_tiles(int unsigned shape, int unsigned fold);
    int unsigned lines = (Depth + (1 << fold) - 1) >> fold;
    return ((lines + shape_depth(
        shape
    ) - 1) / shape_depth(
        shape
    )) * (((Width << fold) + shape_width(
        shape
    ) - 1) / shape_width(
        shape
    ));
  endfunction

  function automatic int unsigned shape_cost(int unsigned choice);
    return shape_tiles(choice / (MaxFoldLog + 1), choice % (MaxFoldLog + 1)) *
        shape_area(choice / (MaxFoldLog + 1));
  endfunction

  // shape and fold of the smallest area, then of the fewest macros
  function automatic int unsigned best_choice();
    int unsigned best = 0;
    for (int unsigned choice = 1; choice < NumShapes * (MaxFoldLog + 1); choice++) begin
      if ((1 << (choice % (MaxFoldLog + 1))) <= Depth / 2 && (shape_cost(
              choice
          ) < shape_cost(
              best
          ) || (shape_cost(
              choice
          ) == shape_cost(
              best
          ) && shape_tiles(
              choice / (MaxFoldLog + 1), choice % (MaxFoldLog + 1)
          ) < shape_tiles(
              best / (MaxFoldLog + 1), best % (MaxFoldLog + 1)
          )))) begin
        best = choice;
      end
    end
    return best;
  endfunction

`ifdef SYNTHESIS
  localparam int unsigned FlopBits = 4096;
  localparam bit UseMacros = (Width * Depth > FlopBits);
`else
  localparam bit UseMacros = 1'b0;
`endif

  // a read of the address written in the same cycle returns the old word
  if (!UseMacros) begin : g_flops
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
      end
    end
  end else begin : g_macros
    localparam int unsigned Choice = best_choice();
    localparam int unsigned Shape = Choice / (MaxFoldLog + 1);
    localparam int unsigned FoldLog = Choice % (MaxFoldLog + 1);
    localparam int unsigned Fold = 1 << FoldLog;
    localparam int unsigned MacroDepth = shape_depth(Shape);
    localparam int unsigned MacroWidth = shape_width(Shape);
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Lines = (Depth + Fold - 1) / Fold;
    localparam int unsigned LineAddrW = (Lines > 1) ? $clog2(Lines) : 1;
    localparam int unsigned Rows = (Lines + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width * Fold + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned RowSlots = 1 << RowW;
    localparam int unsigned LaneW = (FoldLog > 0) ? FoldLog : 1;
    localparam int unsigned LineW = Cols * MacroWidth;

    logic [LineAddrW-1:0] wline;
    logic [LineAddrW-1:0] rline;
    logic [LaneW-1:0] wlane;
    logic [LaneW-1:0] rlane;
    logic [MacroAddrW-1:0] macro_waddr;
    logic [MacroAddrW-1:0] macro_raddr;
    logic [RowW-1:0] wrow;
    logic [RowW-1:0] rrow;
    logic [LineW-1:0] wdata_line;
    logic [LineW-1:0] wmask_line;
    logic [RowSlots-1:0][LineW-1:0] rdata_lines;
    logic [Width-1:0] hold_q;

    // word lanes within a line
    if (FoldLog > 0) begin : g_lanes
      assign wlane = waddr_i[FoldLog-1:0];
      assign rlane = raddr_i[FoldLog-1:0];
      assign wline = LineAddrW'(waddr_i >> FoldLog);
      assign rline = LineAddrW'(raddr_i >> FoldLog);
    end else begin : g_one_lane
      assign wlane = '0;
      assign rlane = '0;
      assign wline = waddr_i;
      assign rline = raddr_i;
    end

    assign wdata_line = LineW'({Fold{wdata_i}});
    assign wmask_line = LineW'({Width{1'b1}}) << (wlane * Width);

    // line address split
    if (Rows > 1) begin : g_rows
      assign macro_waddr = wline[MacroAddrW-1:0];
      assign macro_raddr = rline[MacroAddrW-1:0];
      assign wrow = wline[LineAddrW-1:MacroAddrW];
      assign rrow = rline[LineAddrW-1:MacroAddrW];
    end else begin : g_one_row
      assign macro_waddr = MacroAddrW'(wline);
      assign macro_raddr = MacroAddrW'(rline);
      assign wrow = '0;
      assign rrow = '0;
    end

    // macro array
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic write_enable;
      logic read_enable;
      logic [LineW-1:0] row_wmask;
      assign write_enable = we_i && (wrow == RowW'(r));
      assign read_enable = re_i && (rrow == RowW'(r));

      // Each row gates its own copy of the lane mask with its write enable. One mask net would
      // otherwise reach every macro of a lane in every row (2,048 pins in fk_lru), more than
      // the router's buffering repairs.
      assign row_wmask = wmask_line & {LineW{write_enable}};

      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (Shape == File128x64) begin : g_file
          fakeregfile_128x64 u_macro (
              .wclk     (clk_i),
              .rclk     (clk_i),
              .wen_in   (write_enable),
              .ren_in   (read_enable),
              .waddr_in (macro_waddr),
              .raddr_in (macro_raddr),
              .wdata_in (wdata_line[c*MacroWidth+:MacroWidth]),
              .wmask_in (row_wmask[c*MacroWidth+:MacroWidth]),
              .rdata_out(rdata_lines[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Shape == File64x64) begin : g_file
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .rclk     (clk_i),
              .wen_in   (write_enable),
              .ren_in   (read_enable),
              .waddr_in (macro_waddr),
              .raddr_in (macro_raddr),
              .wdata_in (wdata_line[c*MacroWidth+:MacroWidth]),
              .wmask_in (row_wmask[c*MacroWidth+:MacroWidth]),
              .rdata_out(rdata_lines[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : g_file
          fakeregfile_32x46 u_macro (
              .wclk     (clk_i),
              .rclk     (clk_i),
              .wen_in   (write_enable),
              .ren_in   (read_enable),
              .waddr_in (macro_waddr),
              .raddr_in (macro_raddr),
              .wdata_in (wdata_line[c*MacroWidth+:MacroWidth]),
              .wmask_in (row_wmask[c*MacroWidth+:MacroWidth]),
              .rdata_out(rdata_lines[r][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // The macro output is undefined after an idle cycle, while the wrapper holds the last read
    // word. Row and lane selects are registered and the mux stays behind the macro, to keep the
    // read latency at one cycle. A read of the line under write takes the macro's old line.
    // Every SelectW bits of the output take their own copy of the selects, so no select
    // register drives thousands of multiplexers. The copies are kept, as synthesis would
    // otherwise join them.
    localparam int unsigned SelectW = 64;
    localparam int unsigned Selects = (Width + SelectW - 1) / SelectW;

    (* keep *) logic [Selects-1:0] read_q;
    (* keep *) logic [Selects-1:0][RowW-1:0] rrow_q;
    (* keep *) logic [Selects-1:0][LaneW-1:0] rlane_q;

    always_ff @(posedge clk_i) begin
      for (int k = 0; k < Selects; k++) begin
        read_q[k] <= re_i;
        if (re_i) begin
          rrow_q[k]  <= rrow;
          rlane_q[k] <= rlane;
        end
      end
      hold_q <= rdata_o;
    end

    // rows past the last macro read as zero, so the mux index stays in range
    for (genvar r = Rows; r < RowSlots; r++) begin : g_empty_row
      assign rdata_lines[r] = '0;
    end

    for (genvar k = 0; k < Selects; k++) begin : g_select
      localparam int unsigned Low = k * SelectW;
      localparam int unsigned Bits = (Width - Low < SelectW) ? Width - Low : SelectW;

      logic [LineW-1:0] rdata_shifted;

      assign rdata_shifted = rdata_lines[rrow_q[k]] >> (rlane_q[k] * Width);
      assign rdata_o[Low+:Bits] = read_q[k] ? rdata_shifted[Low+:Bits] : hold_q[Low+:Bits];

      logic unused_shifted;

      assign unused_shifted = ^rdata_shifted;
    end
  end

  `FK_ASSERT(waddr_in_range, we_i |-> (32'(waddr_i) < Depth), clk_i, 1'b1)
  `FK_ASSERT(raddr_in_range, re_i |-> (32'(raddr_i) < Depth), clk_i, 1'b1)

endmodule
