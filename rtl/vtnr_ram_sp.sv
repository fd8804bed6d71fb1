// =============================================================================
// vtnr_ram_sp.sv : single-port RAM wrapper
// =============================================================================

// Read data appears one cycle after an enabled read and holds until the next
// enabled read. Simulation and lint use the behavioural model. Synthesis
// builds arrays of up to FLOP_MAX_BITS from flops and tiles larger ones from
// the ASAP7 single-port macros.
module vtnr_ram_sp #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef SYNTHESIS

  // ===========================================================================
  // Macro choice
  // ===========================================================================

  localparam int unsigned FLOP_MAX_BITS = 4096;

  // Macro kinds, with depth, width and Liberty area in 0.001 um2
  localparam int unsigned KIND_256X256 = 0;
  localparam int unsigned KIND_2048X39 = 1;
  localparam int unsigned KIND_64X256 = 2;
  localparam int unsigned KIND_128X64 = 3;
  localparam int unsigned KIND_256X32 = 4;
  localparam int unsigned KIND_COUNT = 5;

  function automatic int unsigned kind_depth(int unsigned kind);
    case (kind)
      KIND_256X256: return 256;
      KIND_2048X39: return 2048;
      KIND_64X256:  return 64;
      KIND_128X64:  return 128;
      default:      return 256;
    endcase
  endfunction

  function automatic int unsigned kind_width(int unsigned kind);
    case (kind)
      KIND_256X256: return 256;
      KIND_2048X39: return 39;
      KIND_64X256:  return 256;
      KIND_128X64:  return 64;
      default:      return 32;
    endcase
  endfunction

  function automatic longint unsigned kind_area(int unsigned kind);
    case (kind)
      KIND_256X256: return 2751883;
      KIND_2048X39: return 3353857;
      KIND_64X256:  return 1517411;
      KIND_128X64:  return 343985;
      default:      return 343985;
    endcase
  endfunction

  function automatic longint unsigned tile_area(int unsigned kind);
    int unsigned rows = (DEPTH + kind_depth(kind) - 1) / kind_depth(kind);
    int unsigned cols = (WIDTH + kind_width(kind) - 1) / kind_width(kind);
    return 64'(rows) * 64'(cols) * kind_area(kind);
  endfunction

  // Kinds are listed largest first. A later kind must save over 1% of the
  // area to win, so that an equal fit keeps the fewer and larger macros.
  function automatic int unsigned best_kind();
    int unsigned best = 0;
    for (int unsigned kind = 1; kind < KIND_COUNT; kind++) begin
      if (tile_area(kind) * 100 < tile_area(best) * 99) best = kind;
    end
    return best;
  endfunction

  localparam int unsigned KIND = best_kind();
  localparam int unsigned MACRO_DEPTH = kind_depth(KIND);
  localparam int unsigned MACRO_WIDTH = kind_width(KIND);
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned ROW_SLOTS = 2 ** ROW_W;

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    vtnr_ram_sp_model #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_model (
        .i_clk  (i_clk),
        .i_en   (i_en),
        .i_we   (i_we),
        .i_addr (i_addr),
        .i_wdata(i_wdata),
        .o_rdata(o_rdata)
    );

  end else begin : g_macro

    // =========================================================================
    // Address split
    // =========================================================================

    logic [    MACRO_ADDR_W-1:0] macro_addr;
    logic [           ROW_W-1:0] row;
    logic [COLS*MACRO_WIDTH-1:0] wdata_wide;
    logic [COLS*MACRO_WIDTH-1:0] rdata_wide [ROW_SLOTS];

    assign wdata_wide = (COLS * MACRO_WIDTH)'(i_wdata);

    if (ADDR_W > MACRO_ADDR_W) begin : g_rows
      assign macro_addr = i_addr[MACRO_ADDR_W-1:0];
      assign row        = ROW_W'(i_addr[ADDR_W-1:MACRO_ADDR_W]);
    end else begin : g_one_row
      assign macro_addr = MACRO_ADDR_W'(i_addr);
      assign row        = '0;
    end

    // =========================================================================
    // Macro tiles
    // =========================================================================

    // Unused row slots read as zero, so the row select has no index past the end
    for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_unused_row
      assign rdata_wide[r] = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic ce;

      assign ce = i_en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MACRO_WIDTH-1:0] wd;
        logic [MACRO_WIDTH-1:0] rd;

        assign wd = wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign rdata_wide[r][c*MACRO_WIDTH+:MACRO_WIDTH] = rd;

        if (KIND == KIND_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (KIND == KIND_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (KIND == KIND_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (KIND == KIND_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (KIND == KIND_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
      end
    end

    // =========================================================================
    // Read data select and hold
    // =========================================================================

    // The macros drive rd_out after writes too, and leave it undefined on idle
    // cycles. A copy of the last read word keeps the model's hold behaviour.
    // read_r needs no reset because it is loaded on every clock.
    logic             read_r;
    logic [ROW_W-1:0] read_row_r;
    logic [WIDTH-1:0] hold_r;

    always_ff @(posedge i_clk) begin
      read_r <= i_en && !i_we;
      if (i_en && !i_we) begin
        read_row_r <= row;
      end
      hold_r <= o_rdata;
    end

    assign o_rdata = read_r ? rdata_wide[read_row_r][WIDTH-1:0] : hold_r;

  end

`else

  vtnr_ram_sp_model #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_model (
      .i_clk  (i_clk),
      .i_en   (i_en),
      .i_we   (i_we),
      .i_addr (i_addr),
      .i_wdata(i_wdata),
      .o_rdata(o_rdata)
  );

`endif

endmodule
