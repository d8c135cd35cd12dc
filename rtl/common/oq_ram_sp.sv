// =============================================================================
// oq_ram_sp.sv : single-port RAM wrapper
// =============================================================================

// Arrays of more than FLOP_BITS_MAX bits are tiled from one ASAP7 macro shape,
// rows for the depth and columns for the width. Smaller arrays stay flops. A
// write returns no read data. With READ_LATENCY 2 the read data is registered
// once more after the macro, which leaves a whole cycle for the reader's logic.
//
// Every access is held off while i_rst_n is asserted. Callers connect a reset
// that is known before the first clock edge (the periphery port reset), since
// the registers that drive i_en are unknown until the reset reaches them and a
// macro would otherwise read or write at random words at power-up.
module oq_ram_sp #(
  parameter  int WIDTH         = 32,
  parameter  int DEPTH         = 1024,
  parameter  int READ_LATENCY  = 1,
  parameter  int FLOP_BITS_MAX = 4096,
  localparam int ADDR_W        = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_rst_n,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [ WIDTH-1:0] i_wdata,
  output logic [ WIDTH-1:0] o_rdata
);

  // ---------------------------------------------------------------------------
  // Macro shapes
  // ---------------------------------------------------------------------------

  localparam int SHAPES = 5;

  // Placement keeps this clear ring (nm) around every macro of the
  // periphery. Shapes are compared with their rings, because a tiling of many
  // small macros that wins on bare area loses the gain to their halos.
  localparam longint HALO = 8000;

  typedef enum int {
    SHAPE_2048X39  = 0,
    SHAPE_256X256  = 1,
    SHAPE_64X256   = 2,
    SHAPE_256X128  = 3,
    SHAPE_256X64   = 4
  } shape_e;

  function automatic int shape_depth(int shape);
    case (shape)
      SHAPE_2048X39: return 2048;
      SHAPE_64X256:  return 64;
      default:       return 256;
    endcase
  endfunction

  function automatic int shape_width(int shape);
    case (shape)
      SHAPE_2048X39: return 39;
      SHAPE_256X128: return 128;
      SHAPE_256X64:  return 64;
      default:       return 256;
    endcase
  endfunction

  // Outlines in nm, from the macros' LEF files
  function automatic longint shape_outline_x(int shape);
    case (shape)
      SHAPE_2048X39: return 20330;
      SHAPE_256X256: return 33250;
      SHAPE_64X256:  return 33250;
      default:       return 16720;
    endcase
  endfunction

  function automatic longint shape_outline_y(int shape);
    case (shape)
      SHAPE_2048X39: return 166600;
      SHAPE_64X256:  return 46800;
      SHAPE_256X64:  return 42000;
      default:       return 84000;
    endcase
  endfunction

  function automatic longint shape_area(int shape);
    return (shape_outline_x(shape) + 2 * HALO) * (shape_outline_y(shape) + 2 * HALO);
  endfunction

  function automatic int tile_count(int shape);
    return ((DEPTH + shape_depth(shape) - 1) / shape_depth(shape))
         * ((WIDTH + shape_width(shape) - 1) / shape_width(shape));
  endfunction

  // Smallest total area with halos, and the fewest macros between equal areas
  function automatic int best_shape();
    longint best_area;
    longint area;
    int     best;
    best      = 0;
    best_area = longint'(tile_count(0)) * shape_area(0);
    for (int shape = 1; shape < SHAPES; shape++) begin
      area = longint'(tile_count(shape)) * shape_area(shape);
      if (area < best_area || (area == best_area && tile_count(shape) < tile_count(best))) begin
        best      = shape;
        best_area = area;
      end
    end
    return best;
  endfunction

  localparam bit USE_MACROS   = WIDTH * DEPTH > FLOP_BITS_MAX;
  localparam int SHAPE        = best_shape();
  localparam int MACRO_DEPTH  = shape_depth(SHAPE);
  localparam int MACRO_WIDTH  = shape_width(SHAPE);
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS         = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLUMNS      = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W        = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int TILED_W      = COLUMNS * MACRO_WIDTH;

  logic [WIDTH-1:0] read_data;
  logic             enable;

  assign enable = i_en && i_rst_n;

  if (USE_MACROS) begin : g_macros

    // -------------------------------------------------------------------------
    // Macro tiles
    // -------------------------------------------------------------------------

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0]        row;
    logic [TILED_W-1:0]      write_tiled;
    // The padding columns of the last macro are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [TILED_W-1:0]      row_data    [ROWS];
    /* verilator lint_on UNUSEDSIGNAL */

    // A bank shallower than the macro leaves the upper address bits at 0
    assign macro_addr  = MACRO_ADDR_W'(i_addr);
    assign row         = (ROWS > 1) ? ROW_W'(i_addr >> MACRO_ADDR_W) : '0;
    assign write_tiled = TILED_W'(i_wdata);

    // One tile, the same for every shape but for the macro's name
`define OQ_RAM_TILE(MACRO) \
    MACRO u_macro ( \
      .clk    (i_clk), \
      .ce_in  (row_en), \
      .we_in  (i_we), \
      .addr_in(macro_addr), \
      .wd_in  (write_tiled[c*MACRO_WIDTH+:MACRO_WIDTH]), \
      .rd_out (tile_read) \
    );

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_en;

      assign row_en = enable && (row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [MACRO_WIDTH-1:0] tile_read;

        if (SHAPE == SHAPE_2048X39) begin : g_2048x39
          `OQ_RAM_TILE(fakeram7_2048x39)
        end else if (SHAPE == SHAPE_256X256) begin : g_256x256
          `OQ_RAM_TILE(fakeram7_256x256)
        end else if (SHAPE == SHAPE_64X256) begin : g_64x256
          `OQ_RAM_TILE(fakeram7_64x256)
        end else if (SHAPE == SHAPE_256X128) begin : g_256x128
          `OQ_RAM_TILE(fakeram_256x128)
        end else begin : g_256x64
          `OQ_RAM_TILE(fakeram_256x64)
        end

        assign row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH] = tile_read;
      end
    end

`undef OQ_RAM_TILE

    // A single row takes no read select, whose register could otherwise hold
    // an index past the one-entry array
    if (ROWS > 1) begin : g_read_select
      logic [ROW_W-1:0] read_row_r;

      always_ff @(posedge i_clk) begin
        if (enable && !i_we) begin
          read_row_r <= row;
        end
      end

      assign read_data = row_data[read_row_r][WIDTH-1:0];
    end else begin : g_one_row
      assign read_data = row_data[0][WIDTH-1:0];
    end

  end else begin : g_flops

    // -------------------------------------------------------------------------
    // Flop array
    // -------------------------------------------------------------------------

    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] read_r;

    always_ff @(posedge i_clk) begin
      if (enable && i_we) begin
        mem[i_addr] <= i_wdata;
      end
      if (enable && !i_we) begin
        read_r <= mem[i_addr];
      end
    end

    assign read_data = read_r;

  end

  // ---------------------------------------------------------------------------
  // Read retiming
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] upset_out;

  if (READ_LATENCY == 2) begin : g_retime
    logic [WIDTH-1:0] retime_r;

    always_ff @(posedge i_clk) begin
      retime_r <= read_data;
    end

    assign o_rdata = retime_r ^ upset_out;
  end else begin : g_direct
    assign o_rdata = read_data ^ upset_out;
  end

  // ---------------------------------------------------------------------------
  // Forced upsets
  // ---------------------------------------------------------------------------

`ifdef SYNTHESIS
  assign upset_out = '0;
`else
  // A testbench marks a stored bit with flip(), reads of that word return it
  // inverted, and the next write to the word clears the mark. This reaches
  // flops and macro tiles alike without writing into their arrays.
  logic [WIDTH-1:0] upset_mask   [int];
  logic [WIDTH-1:0] upset_read_r;
  logic [WIDTH-1:0] upset_retime_r;

  function automatic void flip(int index, int bit_index);
    if (index < 0 || index >= DEPTH || bit_index < 0 || bit_index >= WIDTH) begin
      $fatal(1, "oq_ram_sp: no bit %0d of word %0d to flip", bit_index, index);
    end
    if (!upset_mask.exists(index)) begin
      upset_mask[index] = '0;
    end
    upset_mask[index][bit_index] = ~upset_mask[index][bit_index];
  endfunction

  always @(posedge i_clk) begin
    if (enable && !i_we) begin
      upset_read_r <= upset_mask.exists(int'(i_addr)) ? upset_mask[int'(i_addr)] : '0;
    end
    if (enable && i_we) begin
      upset_mask.delete(int'(i_addr));
    end
    upset_retime_r <= upset_read_r;
  end

  assign upset_out = (READ_LATENCY == 2) ? upset_retime_r : upset_read_r;
`endif

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (READ_LATENCY == 1 || READ_LATENCY == 2)
    else $fatal(1, "oq_ram_sp: READ_LATENCY must be 1 or 2");
  end

  logic past_valid;

  oq_assert_start u_assert_start (
    .i_clk       (i_clk),
    .o_past_valid(past_valid)
  );

  a_addr_in_range :
  assert property (@(posedge i_clk) disable iff (!$sampled(past_valid))
    enable |-> (int'(i_addr) < DEPTH))
  else $error("oq_ram_sp: address %0d beyond depth %0d", i_addr, DEPTH);
`endif

endmodule
