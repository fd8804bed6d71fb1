// =============================================================================
// vtnr_regs.sv : APB4 register file and live set
// =============================================================================

module vtnr_regs
  import vtnr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4 subordinate
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection attributes carry no meaning for this block and are ignored.
    input  logic [           2:0] i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // live configuration and control
    output cfg_t o_cfg,
    output logic o_enable,
    output logic o_commit_pending,
    output logic o_flush_pending,
    input  logic i_commit_taken,
    input  logic i_commit_refused,
    input  logic i_flush_taken,

    // status
    input  logic      [NUM_EVENTS-1:0] i_events,
    input  logic                       i_active,
    input  logic      [   FRAME_W-1:0] i_frame_count,
    input  err_info_t                  i_read_err_info,
    input  err_info_t                  i_write_err_info,
    output logic                       o_irq,

    // statistics read-out, data one cycle after the address
    output logic        o_stats_rd,
    output logic [ 7:0] o_stats_addr,
    input  logic [31:0] i_stats_rdata
);

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam int unsigned WORD_ADDR_W = APB_ADDR_W - 2;

  localparam logic [WORD_ADDR_W-1:0] REG_ID = WORD_ADDR_W'(12'h000 >> 2);
  localparam logic [WORD_ADDR_W-1:0] REG_VERSION = WORD_ADDR_W'(12'h004 >> 2);
  localparam logic [WORD_ADDR_W-1:0] REG_CTRL = WORD_ADDR_W'(12'h008 >> 2);
  localparam logic [WORD_ADDR_W-1:0] REG_STATUS = WORD_ADDR_W'(12'h00C >> 2);
  localparam logic [WORD_ADDR_W-1:0] REG_IRQ_ENABLE = WORD_ADDR_W'(12'h010 >> 2);
  localparam logic [WORD_ADDR_W-1:0] REG_STATE = WORD_ADDR_W'(12'h014 >> 2);
  localparam logic [WORD_ADDR_W-1:0] REG_READ_ERR = WORD_ADDR_W'(12'h018 >> 2);
  localparam logic [WORD_ADDR_W-1:0] REG_WRITE_ERR = WORD_ADDR_W'(12'h01C >> 2);
  localparam logic [WORD_ADDR_W-1:0] REG_SIZE = WORD_ADDR_W'(12'h020 >> 2);
  localparam logic [WORD_ADDR_W-1:0] REG_FORMAT = WORD_ADDR_W'(12'h024 >> 2);
  localparam logic [WORD_ADDR_W-1:0] REG_FILTER = WORD_ADDR_W'(12'h028 >> 2);
  localparam logic [WORD_ADDR_W-1:0] REG_BLEND = WORD_ADDR_W'(12'h02C >> 2);
  localparam logic [WORD_ADDR_W-1:0] REG_SPATIAL = WORD_ADDR_W'(12'h030 >> 2);
  localparam logic [WORD_ADDR_W-1:0] REG_SPATIAL_EDGE = WORD_ADDR_W'(12'h034 >> 2);
  localparam logic [WORD_ADDR_W-1:0] REG_SLOT_FIRST = WORD_ADDR_W'(12'h040 >> 2);
  localparam logic [WORD_ADDR_W-1:0] REG_SLOT_LAST = WORD_ADDR_W'(12'h06C >> 2);
  localparam logic [WORD_ADDR_W-1:0] REG_STATS = WORD_ADDR_W'(12'h400 >> 2);

  // slot base split between the LO and HI registers, in pages
  localparam int unsigned BASE_LO_W = 32 - PAGE_BITS;  // address bits 31:12
  localparam int unsigned BASE_HI_W = PAGE_W - BASE_LO_W;  // address bits 39:32

  // ===========================================================================
  // Reset values
  // ===========================================================================

  localparam logic [DIM_W-1:0] RESET_WIDTH = DIM_W'(64);
  localparam logic [DIM_W-1:0] RESET_HEIGHT = DIM_W'(64);
  localparam depth_e RESET_DEPTH = DEPTH_8;
  localparam logic RESET_BLOCK16 = 1'b1;
  localparam logic [RANGE_W-1:0] RESET_RANGE = RANGE_W'(16);
  localparam logic [2:0] RESET_HISTORY = 3'd5;
  localparam logic [7:0] RESET_EXCL_MULT = 8'd48;
  localparam logic [7:0] RESET_CUT_FRACTION = 8'd128;
  localparam logic [PENALTY_W-1:0] RESET_PENALTY = PENALTY_RESET;
  localparam logic [ANGLES_W-1:0] RESET_ANGLES = ANGLES_W'(1);
  localparam logic [8:0] RESET_WEIGHT = 9'd256;
  localparam logic RESET_SP_ENABLE = 1'b0;
  localparam logic [8:0] RESET_SP_STRENGTH = 9'd256;
  localparam logic [SP_THRESHOLD_W-1:0] RESET_SP_THRESHOLD = SP_THRESHOLD_W'(32);
  localparam logic [SP_GAIN_W-1:0] RESET_SP_GAIN = SP_GAIN_W'(64);

  // ===========================================================================
  // Signals
  // ===========================================================================

  logic                                   setup;
  logic                                   access;
  logic [WORD_ADDR_W-1:0]                 word_addr;
  logic                                   slot_reg;
  logic [     SLOT_W-1:0]                 slot_index;
  logic                                   slot_hi;
  logic                                   stats_reg;
  logic                                   mapped;
  logic                                   read_only;
  logic [ APB_DATA_W-1:0]                 read_value;
  logic [ APB_DATA_W-1:0]                 byte_mask;
  logic [ APB_DATA_W-1:0]                 write_value;
  logic [ NUM_EVENTS-1:0]                 set_bits;
  logic                                   write_ok;

  logic [ APB_DATA_W-1:0]                 rdata_r;
  logic                                   slverr_r;
  logic                                   stats_sel_r;

  cfg_t                                   cfg_r;
  cfg_t                                   cfg_nxt;
  logic                                   enable_r;
  logic                                   enable_nxt;
  logic                                   commit_r;
  logic                                   commit_nxt;
  logic                                   flush_r;
  logic                                   flush_nxt;
  logic [ NUM_EVENTS-1:0]                 status_r;
  logic [ NUM_EVENTS-1:0]                 status_nxt;
  logic [ NUM_EVENTS-1:0]                 irq_enable_r;
  logic [ NUM_EVENTS-1:0]                 irq_enable_nxt;
  logic                                   irq_r;

  logic [  2**SLOT_W-1:0][APB_DATA_W-1:0] slot_lo_value;
  logic [  2**SLOT_W-1:0][APB_DATA_W-1:0] slot_hi_value;

  // ===========================================================================
  // Address decode
  // ===========================================================================

  assign setup      = i_psel && !i_penable;
  assign access     = i_psel && i_penable;
  assign word_addr  = i_paddr[APB_ADDR_W-1:2];
  assign slot_reg   = (word_addr >= REG_SLOT_FIRST) && (word_addr <= REG_SLOT_LAST);
  assign slot_index = SLOT_W'((word_addr - REG_SLOT_FIRST) >> 1);
  assign slot_hi    = word_addr[0];
  assign stats_reg  = (word_addr[WORD_ADDR_W-1:8] == REG_STATS[WORD_ADDR_W-1:8]);

  always_comb begin
    mapped    = 1'b1;
    read_only = 1'b0;
    if (slot_reg) begin
      read_only = 1'b0;
    end else if (stats_reg) begin
      read_only = 1'b1;
    end else begin
      case (word_addr)
        REG_ID, REG_VERSION, REG_STATE, REG_READ_ERR, REG_WRITE_ERR: read_only = 1'b1;
        REG_CTRL,
        REG_STATUS,
        REG_IRQ_ENABLE,
        REG_SIZE,
        REG_FORMAT,
        REG_FILTER,
        REG_BLEND,
        REG_SPATIAL,
        REG_SPATIAL_EDGE:
        read_only = 1'b0;
        default: mapped = 1'b0;
      endcase
    end
  end

  // ===========================================================================
  // Register images
  // ===========================================================================

  // Slot indexes 6 and 7 are not decoded. Their images read zero so that
  // every index of the table is defined.
  for (genvar s = 0; s < 2 ** SLOT_W; s++) begin : g_slot_value
    if (s < NUM_SLOTS) begin : g_slot
      assign slot_lo_value[s] = {cfg_r.slot_base[s][BASE_LO_W-1:0], PAGE_BITS'(0)};
      assign slot_hi_value[s] = APB_DATA_W'(cfg_r.slot_base[s][PAGE_W-1:BASE_LO_W]);
    end else begin : g_pad
      assign slot_lo_value[s] = '0;
      assign slot_hi_value[s] = '0;
    end
  end

  always_comb begin
    read_value = '0;
    if (slot_reg) begin
      read_value = slot_hi ? slot_hi_value[slot_index] : slot_lo_value[slot_index];
    end else begin
      case (word_addr)
        REG_ID:           read_value = BLOCK_ID;
        REG_VERSION:      read_value = BLOCK_VERSION;
        REG_CTRL:         read_value = {29'd0, flush_r, commit_r, enable_r};
        REG_STATUS:       read_value = APB_DATA_W'(status_r);
        REG_IRQ_ENABLE:   read_value = APB_DATA_W'(irq_enable_r);
        REG_STATE:        read_value = {i_frame_count, 13'd0, flush_r, commit_r, i_active};
        REG_READ_ERR: begin
          read_value = {
            9'd0,
            i_read_err_info.slot,
            i_read_err_info.resp,
            i_read_err_info.ref_index,
            i_read_err_info.frame
          };
        end
        REG_WRITE_ERR: begin
          read_value = {
            9'd0, i_write_err_info.slot, i_write_err_info.resp, 2'd0, i_write_err_info.frame
          };
        end
        REG_SIZE:         read_value = {3'd0, cfg_r.height, 3'd0, cfg_r.width};
        REG_FORMAT: begin
          read_value = {
            9'd0,
            cfg_r.angles,
            1'd0,
            cfg_r.hist_depth,
            3'd0,
            cfg_r.search_range,
            3'd0,
            cfg_r.block16,
            2'd0,
            cfg_r.depth
          };
        end
        REG_FILTER:       read_value = {8'd0, cfg_r.penalty, cfg_r.cut_fraction, cfg_r.excl_mult};
        REG_BLEND:        read_value = {23'd0, cfg_r.weight};
        REG_SPATIAL:      read_value = {7'd0, cfg_r.sp_strength, 15'd0, cfg_r.sp_enable};
        REG_SPATIAL_EDGE: read_value = {8'd0, cfg_r.sp_gain, cfg_r.sp_threshold};
        default:          read_value = '0;
      endcase
    end
  end

  // ===========================================================================
  // Read data and error
  // ===========================================================================

  // Read data and PSLVERR are captured in the setup phase so that PRDATA
  // leaves a flop, except for the statistics word, which the statistics unit
  // presents in the access phase.
  // The error flag resets high, so a transfer whose setup phase fell in reset
  // fails in its access phase instead of completing with stale decode.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r     <= '0;
      slverr_r    <= 1'b1;
      stats_sel_r <= 1'b0;
    end else if (setup) begin
      rdata_r     <= (mapped && !i_pwrite && !stats_reg) ? read_value : '0;
      slverr_r    <= !mapped || (i_pwrite && read_only);
      stats_sel_r <= stats_reg && !i_pwrite;
    end
  end

  assign o_stats_rd = setup && stats_reg && !i_pwrite;
  assign o_stats_addr = word_addr[7:0];

  // A transfer whose access phase meets reset completes with an error and no
  // data, because the registers behind it take their reset values at that edge.
  assign o_pready = 1'b1;
  assign o_pslverr = access && (slverr_r || !i_rst_n);
  assign o_prdata = (!access || !i_rst_n) ? '0 : stats_sel_r ? i_stats_rdata : rdata_r;

  // ===========================================================================
  // Write decode
  // ===========================================================================

  assign write_ok = access && i_pwrite && !slverr_r;

  for (genvar b = 0; b < 4; b++) begin : g_byte_mask
    assign byte_mask[8*b+:8] = {8{i_pstrb[b]}};
  end

  assign write_value = (read_value & ~byte_mask) | (i_pwdata & byte_mask);
  assign set_bits    = i_pwdata[NUM_EVENTS-1:0] & byte_mask[NUM_EVENTS-1:0];

  // ===========================================================================
  // Live set
  // ===========================================================================

  always_comb begin
    cfg_nxt = cfg_r;
    if (write_ok) begin
      if (slot_reg) begin
        if (slot_hi) begin
          cfg_nxt.slot_base[slot_index][PAGE_W-1:BASE_LO_W] = write_value[BASE_HI_W-1:0];
        end else begin
          cfg_nxt.slot_base[slot_index][BASE_LO_W-1:0] = write_value[APB_DATA_W-1:PAGE_BITS];
        end
      end else begin
        case (word_addr)
          REG_SIZE: begin
            cfg_nxt.width  = write_value[12:0];
            cfg_nxt.height = write_value[28:16];
          end
          REG_FORMAT: begin
            cfg_nxt.depth        = depth_e'(write_value[1:0]);
            cfg_nxt.block16      = write_value[4];
            cfg_nxt.search_range = write_value[12:8];
            cfg_nxt.hist_depth   = write_value[18:16];
            cfg_nxt.angles       = write_value[22:20];
          end
          REG_FILTER: begin
            cfg_nxt.excl_mult    = write_value[7:0];
            cfg_nxt.cut_fraction = write_value[15:8];
            cfg_nxt.penalty      = write_value[23:16];
          end
          REG_BLEND: begin
            cfg_nxt.weight = write_value[8:0];
          end
          REG_SPATIAL: begin
            cfg_nxt.sp_enable   = write_value[0];
            cfg_nxt.sp_strength = write_value[24:16];
          end
          REG_SPATIAL_EDGE: begin
            cfg_nxt.sp_threshold = write_value[15:0];
            cfg_nxt.sp_gain      = write_value[23:16];
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r.width        <= RESET_WIDTH;
      cfg_r.height       <= RESET_HEIGHT;
      cfg_r.depth        <= RESET_DEPTH;
      cfg_r.block16      <= RESET_BLOCK16;
      cfg_r.search_range <= RESET_RANGE;
      cfg_r.hist_depth   <= RESET_HISTORY;
      cfg_r.excl_mult    <= RESET_EXCL_MULT;
      cfg_r.cut_fraction <= RESET_CUT_FRACTION;
      cfg_r.penalty      <= RESET_PENALTY;
      cfg_r.weight       <= RESET_WEIGHT;
      cfg_r.sp_enable    <= RESET_SP_ENABLE;
      cfg_r.sp_strength  <= RESET_SP_STRENGTH;
      cfg_r.sp_threshold <= RESET_SP_THRESHOLD;
      cfg_r.sp_gain      <= RESET_SP_GAIN;
      cfg_r.angles       <= RESET_ANGLES;
      cfg_r.slot_base    <= '0;
    end else begin
      cfg_r <= cfg_nxt;
    end
  end

  // ===========================================================================
  // Control, status and interrupt
  // ===========================================================================

  always_comb begin
    enable_nxt     = enable_r;
    irq_enable_nxt = irq_enable_r;
    commit_nxt     = commit_r && !i_commit_taken;
    flush_nxt      = flush_r && !i_flush_taken;
    status_nxt     = status_r;

    if (write_ok && !slot_reg) begin
      case (word_addr)
        REG_CTRL: begin
          enable_nxt = write_value[0];
          commit_nxt = commit_nxt || set_bits[1];
          flush_nxt  = flush_nxt || set_bits[2];
        end
        REG_STATUS:     status_nxt = status_r & ~set_bits;
        REG_IRQ_ENABLE: irq_enable_nxt = write_value[NUM_EVENTS-1:0];
        default:        ;
      endcase
    end

    // an event wins over a clear in the same cycle
    status_nxt = status_nxt | i_events;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r     <= 1'b0;
      commit_r     <= 1'b0;
      flush_r      <= 1'b0;
      status_r     <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      enable_r     <= enable_nxt;
      commit_r     <= commit_nxt;
      flush_r      <= flush_nxt;
      status_r     <= status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r        <= |(status_r & irq_enable_r);
    end
  end

  assign o_irq            = irq_r;
  assign o_cfg            = cfg_r;
  assign o_enable         = enable_r;
  assign o_commit_pending = commit_r;
  assign o_flush_pending  = flush_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> i_psel && i_penable && $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && (!i_pwrite || ($stable(
      i_pwdata
  ) && $stable(
      i_pstrb
  ))));
  a_reset_access_fails :
  assert property (@(posedge i_clk) access && !i_rst_n |-> o_pslverr && o_prdata == '0);
  a_reset_setup_fails :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access && $past(
      !i_rst_n
  ) |-> o_pslverr && !write_ok);
  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |-> $past(setup));
  a_commit_take_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_taken |-> commit_r);
  a_flush_take_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush_taken |-> flush_r);
  a_refused_raises_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit_refused |=> i_events[EV_CONFIG_ERR]);
  a_write_err_no_ref :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write_err_info.ref_index == '0);
  a_irq_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ##1 irq_r == |($past(
      status_r
  ) & $past(
      irq_enable_r
  )));
`endif

endmodule
