// =============================================================================
// vtnr_scoreboard.svh : output frames against the reference model
// =============================================================================

class vtnr_scoreboard;

  vtnr_model_frame        expected       [ $];
  vtnr_model_frame        dram_pending   [ $];
  beat_t                  out_beats      [ $];
  longint unsigned        out_first_cycle[ $];

  int unsigned            frames_compared      = 0;
  int unsigned            frames_failed        = 0;
  int unsigned            frames_expected      = 0;
  bit               [6:0] events_seen          = '0;
  bit               [6:0] events_optional      = '0;
  vtnr_model_frame        last_compared;

  // compared model frames kept for analysis
  bit                     keep                 = 1'b0;
  vtnr_model_frame        kept           [ $];

  // optional second reference for scenes where every candidate equals the
  // current pixel, so the output must equal the masked input
  bit                     check_identity       = 1'b0;
  shortint unsigned       identity_pix   [];
  int unsigned            identity_margin      = 0;  // border pixels left out

  // deliberate test error, one expected pixel changed in this frame
  int                     plant_frame          = -1;

  function void reset();
    expected.delete();
    dram_pending.delete();
    out_beats.delete();
  endfunction

  function void clear_events();
    events_seen     = '0;
    events_optional = '0;
  endfunction

  function bit pending();
    return expected.size() > 0;
  endfunction

  function void add_expected(vtnr_model_frame frame);
    expected.push_back(frame);
    dram_pending.push_back(frame);
    frames_expected++;
    vtnr_tb_log::debug($sformatf(
                       "model frame %0d slot %0d refs %0d malformed %0b events 0x%02h",
                       frame.frame_num,
                       frame.slot,
                       frame.num_refs,
                       frame.malformed,
                       frame.events
                       ));
    compare_ready();
  endfunction

  function void output_beat(beat_t beat);
    out_beats.push_back(beat);
    if (expected.size() > 0 && out_beats.size() >= pixels_of(expected[0])) compare_ready();
  endfunction

  static function int unsigned pixels_of(vtnr_model_frame frame);
    return frame.cfg.width * frame.cfg.height;
  endfunction

  function void compare_ready();
    while (expected.size() > 0 &&
           out_beats.size() >= pixels_of(expected[0])) begin compare(expected.pop_front());
        end
  endfunction

  // ===========================================================================
  // Frame compare
  // ===========================================================================

  function void compare(vtnr_model_frame frame);
    int unsigned width = frame.cfg.width;
    int unsigned height = frame.cfg.height;
    int unsigned wrong = 0;
    int unsigned wrong_identity = 0;
    string       first = "";
    string       first_identity = "";

    if (frame.out_pix.size() != width * height)
      vtnr_tb_log::error($sformatf(
                         "model frame %0d holds %0d pixels for %0dx%0d",
                         frame.frame_num,
                         frame.out_pix.size(),
                         width,
                         height
                         ));

    for (int unsigned i = 0; i < width * height; i++) begin
      beat_t            beat = out_beats.pop_front();
      int unsigned      x = i % width;
      int unsigned      y = i / width;
      shortint unsigned want = (i < frame.out_pix.size()) ? frame.out_pix[i] : 16'h0;
      bit               want_user = (i == 0);
      bit               want_last = (x == width - 1);

      if (i == 0 && int'(frame.frame_num) == plant_frame) want ^= 16'h1;

      if (beat.data !== want || beat.user !== want_user || beat.last !== want_last) begin
        if (wrong == 0)
          first = $sformatf(
              "x=%0d y=%0d expected data=0x%04h user=%0b last=%0b got data=0x%04h user=%0b last=%0b",
              x,
              y,
              want,
              want_user,
              want_last,
              beat.data,
              beat.user,
              beat.last
          );
        wrong++;
      end

      if (check_identity && i < identity_pix.size() && beat.data !== identity_pix[i] &&
          x >= identity_margin && x + identity_margin < width && y >= identity_margin &&
          y + identity_margin < height) begin
        if (wrong_identity == 0)
          first_identity = $sformatf(
              "x=%0d y=%0d masked input=0x%04h got 0x%04h", x, y, identity_pix[i], beat.data
          );
        wrong_identity++;
      end
    end

    frames_compared++;
    events_seen |= frame.events;
    events_optional |= frame.events_optional;
    last_compared = frame;
    if (keep) kept.push_back(frame);
    if (wrong > 0) begin
      frames_failed++;
      vtnr_tb_log::error($sformatf(
                         "output mismatch: config %s, frame %0d (slot %0d, %0d refs, malformed %0b), first wrong pixel %s, %0d pixels wrong",
                         vtnr_tb_cfg::describe_model(
                             frame.cfg
                         ),
                         frame.frame_num,
                         frame.slot,
                         frame.num_refs,
                         frame.malformed,
                         first,
                         wrong
                         ));
    end
    if (wrong_identity > 0)
      vtnr_tb_log::error($sformatf(
                         "static scene: config %s, frame %0d, output differs from input at %s, %0d pixels",
                         vtnr_tb_cfg::describe_model(
                             frame.cfg
                         ),
                         frame.frame_num,
                         first_identity,
                         wrong_identity
                         ));
    vtnr_tb_log::debug($sformatf("frame %0d compared, %0d wrong", frame.frame_num, wrong));
  endfunction

  // ===========================================================================
  // End of run
  // ===========================================================================

  function void final_check();
    foreach (expected[i])
    vtnr_tb_log::error($sformatf(
                       "frame %0d (%s) expected by the model was not output, %0d of its pixels seen",
                       expected[i].frame_num,
                       vtnr_tb_cfg::describe_model(
                           expected[i].cfg
                       ),
                       i == 0 ? out_beats.size() : 0
                       ));
    if (expected.size() == 0 && out_beats.size() > 0)
      vtnr_tb_log::error(
          $sformatf("%0d output pixels beyond the frames the model expects", out_beats.size()));
    if (frames_expected == 0)
      vtnr_tb_log::error("the model produced no frame, nothing was compared");
  endfunction

endclass
