// =============================================================================
// vtnr_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

// Read data appears one cycle after an enabled read and holds until the next
// enabled read. A read and a write of the same address in one cycle return
// the old data. Simulation and lint use the behavioural model. Synthesis
// builds arrays of up to FLOP_MAX_BITS from flops and tiles larger ones from
// the ASAP7 register-file macros, which have a read and a write port.
module vtnr_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

`ifdef SYNTHESIS

  // ===========================================================================
  // Macro choice
  // ===========================================================================

  localparam int unsigned FLOP_MAX_BITS = 4096;

  // Macro kinds, with depth, width and Liberty area in 0.001 um2. The
  // 128x64 register file is not used because its M4 supply rails end 0.024 um
  // from its pins, and the router cannot reach those pins without spacing
  // faults.
  localparam int unsigned KIND_64X64 = 0;
  localparam int unsigned KIND_32X46 = 1;
  localparam int unsigned KIND_COUNT = 2;

  function automatic int unsigned kind_depth(int unsigned kind);
    case (kind)
      KIND_64X64: return 64;
      default:    return 32;
    endcase
  endfunction

  function automatic int unsigned kind_width(int unsigned kind);
    case (kind)
      KIND_64X64: return 64;
      default:    return 46;
    endcase
  endfunction

  function automatic longint unsigned kind_area(int unsigned kind);
    case (kind)
      KIND_64X64: return 229324;
      default:    return 82413;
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

    vtnr_ram_1r1w_model #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_model (
        .i_clk    (i_clk),
        .i_wr_en  (i_wr_en),
        .i_wr_addr(i_wr_addr),
        .i_wr_data(i_wr_data),
        .i_rd_en  (i_rd_en),
        .i_rd_addr(i_rd_addr),
        .o_rd_data(o_rd_data)
    );

  end else begin : g_macro

    // =========================================================================
    // Address split
    // =========================================================================

    logic [    MACRO_ADDR_W-1:0] wr_macro_addr;
    logic [    MACRO_ADDR_W-1:0] rd_macro_addr;
    logic [           ROW_W-1:0] wr_row;
    logic [           ROW_W-1:0] rd_row;
    logic [COLS*MACRO_WIDTH-1:0] wdata_wide;
    logic [COLS*MACRO_WIDTH-1:0] rdata_wide    [ROW_SLOTS];

    assign wdata_wide = (COLS * MACRO_WIDTH)'(i_wr_data);

    if (ADDR_W > MACRO_ADDR_W) begin : g_rows
      assign wr_macro_addr = i_wr_addr[MACRO_ADDR_W-1:0];
      assign rd_macro_addr = i_rd_addr[MACRO_ADDR_W-1:0];
      assign wr_row        = ROW_W'(i_wr_addr[ADDR_W-1:MACRO_ADDR_W]);
      assign rd_row        = ROW_W'(i_rd_addr[ADDR_W-1:MACRO_ADDR_W]);
    end else begin : g_one_row
      assign wr_macro_addr = MACRO_ADDR_W'(i_wr_addr);
      assign rd_macro_addr = MACRO_ADDR_W'(i_rd_addr);
      assign wr_row        = '0;
      assign rd_row        = '0;
    end

    // =========================================================================
    // Macro tiles
    // =========================================================================

    // Unused row slots read as zero, so the row select has no index past the end
    for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_unused_row
      assign rdata_wide[r] = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic wen;
      logic ren;

      assign wen = i_wr_en && (wr_row == ROW_W'(r));
      assign ren = i_rd_en && (rd_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MACRO_WIDTH-1:0] wd;
        logic [MACRO_WIDTH-1:0] rd;

        assign wd = wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign rdata_wide[r][c*MACRO_WIDTH+:MACRO_WIDTH] = rd;

        if (KIND == KIND_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (i_clk),
              .wen_in   (wen),
              .waddr_in (wr_macro_addr),
              .wdata_in (wd),
              .wmask_in ('1),
              .rclk     (i_clk),
              .ren_in   (ren),
              .raddr_in (rd_macro_addr),
              .rdata_out(rd)
          );
        end else if (KIND == KIND_32X46) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (i_clk),
              .wen_in   (wen),
              .waddr_in (wr_macro_addr),
              .wdata_in (wd),
              .wmask_in ('1),
              .rclk     (i_clk),
              .ren_in   (ren),
              .raddr_in (rd_macro_addr),
              .rdata_out(rd)
          );
        end
      end
    end

    // =========================================================================
    // Read data select and hold
    // =========================================================================

    // The macros leave rdata_out undefined after a cycle without a read, so a
    // copy of the last read word keeps the model's hold behaviour. read_r
    // needs no reset because it is loaded on every clock.
    logic             read_r;
    logic [ROW_W-1:0] read_row_r;
    logic [WIDTH-1:0] hold_r;

    always_ff @(posedge i_clk) begin
      read_r <= i_rd_en;
      if (i_rd_en) begin
        read_row_r <= rd_row;
      end
      hold_r <= o_rd_data;
    end

    assign o_rd_data = read_r ? rdata_wide[read_row_r][WIDTH-1:0] : hold_r;

  end

`else

  vtnr_ram_1r1w_model #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_model (
      .i_clk    (i_clk),
      .i_wr_en  (i_wr_en),
      .i_wr_addr(i_wr_addr),
      .i_wr_data(i_wr_data),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_addr),
      .o_rd_data(o_rd_data)
  );

`endif

endmodule
