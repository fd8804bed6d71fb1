// =============================================================================
// vtnr_input_monitor.svh : accepted beats and register writes to the model
// =============================================================================

class vtnr_input_monitor;

  virtual vtnr_axis_if        vif;
  virtual vtnr_apb_if         apb;
  vtnr_model                  model;
  vtnr_scoreboard             scoreboard;
  vtnr_perf_monitor           perf;

  // register shadow, reset values from the field table
  logic                [31:0] size_reg;
  logic                [31:0] format_reg;
  logic                [31:0] filter_reg;
  logic                [31:0] blend_reg;
  logic                [31:0] spatial_reg;
  logic                [31:0] spatial_edge_reg;
  logic                [31:0] slot_lo          [NUM_SLOTS];
  logic                [31:0] slot_hi          [NUM_SLOTS];
  logic                [31:0] irq_enable;
  bit                         enable;

  longint unsigned            beats_accepted                = 0;
  int unsigned                frames_begun                  = 0;  // as counted by the model
  int unsigned                commits_written               = 0;
  longint unsigned            last_beat_cycle               = 0;
  bit                         setup_in_reset                = 1'b0;

  function new(virtual vtnr_axis_if vif, virtual vtnr_apb_if apb, vtnr_model model,
               vtnr_scoreboard scoreboard, vtnr_perf_monitor perf);
    this.vif        = vif;
    this.apb        = apb;
    this.model      = model;
    this.scoreboard = scoreboard;
    this.perf       = perf;
    reset();
  endfunction

  function void reset();
    size_reg         = 32'h0040_0040;
    format_reg       = 32'h0015_1010;
    filter_reg       = 32'h0008_8030;
    blend_reg        = 32'h0000_0100;
    spatial_reg      = 32'h0100_0000;
    spatial_edge_reg = 32'h0040_0020;
    irq_enable       = '0;
    enable           = 1'b0;
    frames_begun     = 0;
    foreach (slot_lo[i]) begin
      slot_lo[i] = '0;
      slot_hi[i] = '0;
    end
  endfunction

  function vtnr_model_cfg live_set();
    vtnr_model_cfg cfg = new();
    cfg.width        = size_reg[12:0];
    cfg.height       = size_reg[28:16];
    cfg.depth_code   = format_reg[1:0];
    cfg.block16      = format_reg[4];
    cfg.search_range = format_reg[12:8];
    cfg.hist_depth   = format_reg[18:16];
    cfg.angles       = format_reg[22:20];
    cfg.excl_mult    = filter_reg[7:0];
    cfg.cut_fraction = filter_reg[15:8];
    cfg.penalty      = filter_reg[23:16];
    cfg.weight       = blend_reg[8:0];
    cfg.sp_enable    = spatial_reg[0];
    cfg.sp_strength  = spatial_reg[24:16];
    cfg.sp_threshold = spatial_edge_reg[15:0];
    cfg.sp_gain      = spatial_edge_reg[23:16];
    foreach (cfg.slot_base[i])
    cfg.slot_base[i] = {24'b0, slot_hi[i][7:0], slot_lo[i][31:12], 12'b0};
    return cfg;
  endfunction

  static function logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb,
                                     logic [31:0] mask);
    logic [31:0] value = old;
    for (int b = 0; b < 4; b++) if (strb[b]) value[b*8+:8] = data[b*8+:8];
    return value & mask;
  endfunction

  function void pop_frames();
    vtnr_model_frame frame;
    while (model.pop_frame(frame)) scoreboard.add_expected(frame);
  endfunction

  function void end_of_input();
    model.end_of_input();
    pop_frames();
  endfunction

  // ===========================================================================
  // Register writes
  // ===========================================================================

  function void register_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [11:0] word = {addr[11:2], 2'b00};
    bit          live = 1'b1;

    case (word)
      REG_CTRL: begin
        live = 1'b0;
        if (strb[0]) begin
          enable = data[0];
          model.write_enable(data[0]);
          if (data[1]) begin
            commits_written++;
            model.write_commit();
          end
          if (data[2]) model.write_flush();
        end
      end
      REG_IRQ_ENABLE: begin
        live       = 1'b0;
        irq_enable = merge(irq_enable, data, strb, 32'hFF);
      end
      REG_SIZE: size_reg = merge(size_reg, data, strb, 32'h1FFF_1FFF);
      REG_FORMAT: format_reg = merge(format_reg, data, strb, 32'h0077_1F13);
      REG_FILTER: filter_reg = merge(filter_reg, data, strb, 32'h00FF_FFFF);
      REG_BLEND: blend_reg = merge(blend_reg, data, strb, 32'h0000_01FF);
      REG_SPATIAL: spatial_reg = merge(spatial_reg, data, strb, 32'h01FF_0001);
      REG_SPATIAL_EDGE: spatial_edge_reg = merge(spatial_edge_reg, data, strb, 32'h00FF_FFFF);
      default: begin
        if (word >= REG_SLOT_BASE && word <= 12'h06C) begin
          int index = (word - REG_SLOT_BASE) >> 3;
          if (word[2]) slot_hi[index] = merge(slot_hi[index], data, strb, 32'h0000_00FF);
          else slot_lo[index] = merge(slot_lo[index], data, strb, 32'hFFFF_F000);
        end else begin
          live = 1'b0;
        end
      end
    endcase
    if (live) model.write_live(live_set());
  endfunction

  // ===========================================================================
  // Monitor
  // ===========================================================================

  // Within one cycle the accepted beat goes to the model before the register
  // write, because the block has taken any commit before the beat's edge.
  task run();
    forever begin
      @(posedge vif.clk);

      // A write whose setup phase met the reset fails in its access phase.
      if (apb.psel === 1'b1 && apb.penable !== 1'b1) setup_in_reset = vif.rst_n !== 1'b1;
      if (vif.rst_n !== 1'b1) continue;

      if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
        beat_t beat;
        beat.data = vif.tdata;
        beat.user = vif.tuser;
        beat.last = vif.tlast;
        beats_accepted++;
        last_beat_cycle = vif.cycle;
        model.push_beat(beat.data, beat.user, beat.last, beat.user ? int'(vif.steer) : 0);
        frames_begun = model.frames_begun();
        perf.input_beat(beat, vif.cycle);
        pop_frames();
      end

      if (apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pready === 1'b1 && apb.pwrite === 1'b1
          && !setup_in_reset && !vtnr_apb_driver::expect_error(
              apb.paddr, 1'b1
          ))
        register_write(apb.paddr, apb.pwdata, apb.pstrb);
    end
  endtask

endclass
