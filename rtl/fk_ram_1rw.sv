`include "fk_assert.svh"

module fk_ram_1rw #(
    parameter  int unsigned Width = 64,
    parameter  int unsigned Depth = 256,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  // macro shapes
  localparam int unsigned Ram256x256 = 0;
  localparam int unsigned Ram64x256 = 1;
  localparam int unsigned Ram2048x39 = 2;
  localparam int unsigned Ram256x64 = 3;
  localparam int unsigned Ram128x64 = 4;
  localparam int unsigned NumShapes = Ram128x64 + 1;

  function automatic int unsigned shape_depth(int unsigned shape);
    case (shape)
      Ram256x256: return 256;
      Ram64x256:  return 64;
      Ram2048x39: return 2048;
      Ram256x64:  return 256;
      default:    return 128;
    endcase
  endfunction

  function automatic int unsigned shape_width(int unsigned shape);
    case (shape)
      Ram256x256: return 256;
      Ram64x256:  return 256;
      Ram2048x39: return 39;
      default:    return 64;
    endcase
  endfunction

  // area in um2 with the 2 um placement halo on every side, so small macros pay for their spacing
  function automatic int unsigned shape_area(int unsigned shape);
    case (shape)
      Ram256x256: return 3278;
      Ram64x256:  return 1892;
      Ram2048x39: return 4151;
      Ram256x64:  return 953;
      default:    return 530;
    endcase
  endfunction

  function automatic int unsigned shape_tiles(int unsigned shape);
    return ((Depth + shape_depth(shape) - 1) / shape_depth(shape)) *
        ((Width + shape_width(shape) - 1) / shape_width(shape));
  endfunction

  // smallest area, then fewest macros
  function automatic int unsigned best_shape();
    int unsigned best = 0;
    for (int unsigned shape = 1; shape < NumShapes; shape++) begin
      if (shape_tiles(
              shape
          ) * shape_area(
              shape
          ) < shape_tiles(
              best
          ) * shape_area(
              best
          ) || (shape_tiles(
              shape
          ) * shape_area(
              shape
          ) == shape_tiles(
              best
          ) * shape_area(
              best
          ) && shape_tiles(
              shape
          ) < shape_tiles(
              best
          ))) begin
        best = shape;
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

  if (!UseMacros) begin : g_flops
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end
  end else begin : g_macros
    localparam int unsigned Shape = best_shape();
    localparam int unsigned MacroDepth = shape_depth(Shape);
    localparam int unsigned MacroWidth = shape_width(Shape);
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned RowSlots = 1 << RowW;
    localparam int unsigned LineW = Cols * MacroWidth;

    logic [MacroAddrW-1:0] macro_addr;
    logic [RowW-1:0] row;
    logic [LineW-1:0] wdata_line;
    logic [RowSlots-1:0][LineW-1:0] rdata_lines;
    logic [Width-1:0] hold_q;

    // address split
    if (Rows > 1) begin : g_rows
      assign macro_addr = addr_i[MacroAddrW-1:0];
      assign row = addr_i[AddrW-1:MacroAddrW];
    end else begin : g_one_row
      assign macro_addr = MacroAddrW'(addr_i);
      assign row = '0;
    end

    assign wdata_line = LineW'(wdata_i);

    // macro array
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic enable;
      assign enable = req_i && (row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (Shape == Ram256x256) begin : g_ram
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_line[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_lines[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Shape == Ram64x256) begin : g_ram
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_line[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_lines[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Shape == Ram2048x39) begin : g_ram
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_line[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_lines[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Shape == Ram256x64) begin : g_ram
          fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_line[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_lines[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : g_ram
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_line[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_lines[r][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // The macro output is undefined after a write or an idle cycle, while the wrapper holds the
    // last read word. The row select is registered and the mux stays behind the macro, to keep
    // the read latency at one cycle. Every SelectW bits of the output take their own copy of
    // the selects, so no select register drives thousands of multiplexers. The copies are
    // kept, as synthesis would otherwise join them.
    localparam int unsigned SelectW = 64;
    localparam int unsigned Selects = (Width + SelectW - 1) / SelectW;

    (* keep *) logic [Selects-1:0] read_q;
    (* keep *) logic [Selects-1:0][RowW-1:0] row_q;

    always_ff @(posedge clk_i) begin
      for (int k = 0; k < Selects; k++) begin
        read_q[k] <= req_i && !we_i;
        if (req_i && !we_i) begin
          row_q[k] <= row;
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

      logic [RowSlots-1:0][Bits-1:0] slices;

      for (genvar r = 0; r < RowSlots; r++) begin : g_slice
        assign slices[r] = rdata_lines[r][Low+:Bits];
      end

      assign rdata_o[Low+:Bits] = read_q[k] ? slices[row_q[k]] : hold_q[Low+:Bits];
    end

    if (LineW > Width) begin : g_pad
      logic [RowSlots-1:0] unused_pad;

      for (genvar r = 0; r < RowSlots; r++) begin : g_pad_row
        assign unused_pad[r] = ^rdata_lines[r][LineW-1:Width];
      end
    end
  end

  `FK_ASSERT(addr_in_range, req_i |-> (32'(addr_i) < Depth), clk_i, 1'b1)

endmodule
