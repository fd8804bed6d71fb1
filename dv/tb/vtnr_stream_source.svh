// =============================================================================
// vtnr_stream_source.svh : AXI4-Stream video source
// =============================================================================

class vtnr_stream_source;

  virtual vtnr_axis_if vif;
  beat_t               beats      [$];
  int unsigned         steers     [$];
  int unsigned         frame_steer     = 0;  // steering index of the frames pushed next
  int unsigned         steer_cycle     = 0;  // K, advancing frame_steer per frame when set
  int unsigned         gap_percent     = 0;
  bit                  paused          = 1'b0;
  longint unsigned     beats_sent      = 0;

  function new(virtual vtnr_axis_if vif);
    this.vif = vif;
  endfunction

  function void push(beat_queue_t frame);
    foreach (frame[i]) begin
      beats.push_back(frame[i]);
      steers.push_back(frame[i].user ? frame_steer : 0);
    end
    if (steer_cycle != 0) frame_steer = (frame_steer + 1) % steer_cycle;
  endfunction

  function bit presenting();
    return vif.tvalid === 1'b1;
  endfunction

  function bit busy();
    return beats.size() > 0 || presenting();
  endfunction

  function int unsigned queued();
    return beats.size();
  endfunction

  // Drops everything, used with a reset of the block.
  function void abort();
    beats.delete();
    steers.delete();
    vif.tvalid <= 1'b0;
    vif.tuser  <= 1'b0;
    vif.steer  <= '0;
    vif.tlast  <= 1'b0;
  endfunction

  function void drive(beat_t beat, int unsigned steer);
    vif.tvalid <= 1'b1;
    vif.tdata  <= beat.data;
    vif.tuser  <= beat.user;
    vif.tlast  <= beat.last;
    vif.steer  <= beat.user ? 3'(steer) : '0;
  endfunction

  task run();
    vif.tvalid <= 1'b0;
    vif.tdata  <= '0;
    vif.tuser  <= 1'b0;
    vif.tlast  <= 1'b0;
    vif.steer  <= '0;
    forever begin
      @(posedge vif.clk);

      // beat taken at this edge
      if (vif.tvalid === 1'b1 && vif.tready === 1'b1 && vif.rst_n === 1'b1) begin
        if (beats.size() > 0) void'(beats.pop_front());
        if (steers.size() > 0) void'(steers.pop_front());
        beats_sent++;
        vif.tvalid <= 1'b0;
      end else if (vif.tvalid === 1'b1) begin
        // a presented beat stays until it is taken
        continue;
      end

      if (beats.size() > 0 && !paused && $urandom_range(0, 99) >= gap_percent) drive(beats[0], steers[0]);
      else vif.tvalid <= 1'b0;
    end
  endtask

endclass
