// =============================================================================
// tb_unit_waits.svh : cycles each block-chain unit waits, by cause
// =============================================================================

// Counted from the handshakes between the units inside the block. A unit
// waits on its input while it is ready and the input is not valid, on its
// output while its output is valid and not ready, and on the cache while a
// post, read or release of its own is held without ready or while its reads
// are outstanding and none of its cache ports answers in that cycle.

localparam int UNIT_COUNT = 7;
localparam int WAIT_KINDS = 6;
localparam int WAIT_INPUT = 0;
localparam int WAIT_OUTPUT = 1;
localparam int WAIT_CACHE = 2;
localparam int WAIT_POST = 3;  // post or release held
localparam int WAIT_REQUEST = 4;  // read request held
localparam int WAIT_RESPONSE = 5;  // reads outstanding, no response

typedef longint unsigned wait_counts_t[UNIT_COUNT][WAIT_KINDS];

string           unit_names        [UNIT_COUNT] = '{
    "scheduler", "coarse", "fine", "composer", "confidence", "warp", "filter"
};
wait_counts_t    unit_waits;
wait_counts_t    unit_wait_marks   [$];
longint unsigned unit_cycles = 0;
longint unsigned unit_cycle_marks  [$];
int unsigned     est_open          [vtnr_pkg::NUM_REFS];
int unsigned     warp_open         [vtnr_pkg::NUM_REFS];

initial begin
  foreach (unit_waits[u, k]) unit_waits[u][k] = 0;
  foreach (est_open[k]) begin
    est_open[k]  = 0;
    warp_open[k] = 0;
  end
end

function automatic void reset_unit_waits();
  foreach (unit_waits[u, k]) unit_waits[u][k] = 0;
  unit_wait_marks.delete();
  unit_cycle_marks.delete();
  unit_cycles = 0;
endfunction

// The gate-level netlist has no nets between the units, so its runs count
// no waits.
`ifndef VTNR_GATE_LEVEL
always @(posedge clk) begin
  if (rst_n !== 1'b1) begin
    foreach (est_open[k]) begin
      est_open[k]  = 0;
      warp_open[k] = 0;
    end
  end else if (perf != null && perf.enabled) begin
    bit [UNIT_COUNT-1:0] in_wait;
    bit [UNIT_COUNT-1:0] out_wait;
    bit [UNIT_COUNT-1:0] post_wait;
    bit [UNIT_COUNT-1:0] request_wait;
    bit [UNIT_COUNT-1:0] response_wait;
    bit                  est_any;
    bit                  est_answer;
    bit                  comp_any;
    bit                  comp_answer;
    bit                  warp_any;
    bit                  warp_answer;

    in_wait       = '0;
    out_wait      = '0;
    post_wait     = '0;
    request_wait  = '0;
    response_wait = '0;

    // descriptor chain
    out_wait[0] = u_dut.sched_valid === 1'b1 && u_dut.sched_ready !== 1'b1;
    in_wait[1]  = u_dut.sched_ready === 1'b1 && u_dut.sched_valid !== 1'b1;
    out_wait[1] = u_dut.coarse_valid === 1'b1 && u_dut.coarse_ready !== 1'b1;
    in_wait[2]  = u_dut.coarse_ready === 1'b1 && u_dut.coarse_valid !== 1'b1;
    out_wait[2] = u_dut.fine_valid === 1'b1 && u_dut.fine_ready !== 1'b1;
    in_wait[3]  = u_dut.fine_ready === 1'b1 && u_dut.fine_valid !== 1'b1;
    out_wait[3] = u_dut.comp_valid === 1'b1 && u_dut.comp_ready !== 1'b1;
    in_wait[4]  = u_dut.comp_ready === 1'b1 && u_dut.comp_valid !== 1'b1;
    out_wait[4] = u_dut.conf_valid === 1'b1 && u_dut.conf_ready !== 1'b1;
    in_wait[5]  = u_dut.conf_ready === 1'b1 && u_dut.conf_valid !== 1'b1;
    out_wait[5] = u_dut.beat_valid === 1'b1 && u_dut.beat_ready !== 1'b1;
    in_wait[6]  = u_dut.beat_ready === 1'b1 && u_dut.beat_valid !== 1'b1;

    // posts and releases held
    post_wait[1] = u_dut.post_valid[0] === 1'b1 && u_dut.post_ready[0] !== 1'b1;
    for (int k = 1; k < vtnr_pkg::NUM_REFS; k++)
    if (u_dut.post_valid[k] === 1'b1 && u_dut.post_ready[k] !== 1'b1) post_wait[3] = 1'b1;
    for (int k = 0; k < vtnr_pkg::NUM_REFS; k++)
    if (u_dut.release_valid[k] === 1'b1 && u_dut.release_ready[k] !== 1'b1) post_wait[5] = 1'b1;

    // read requests held
    request_wait[2] = u_dut.est_req_valid[0] === 1'b1 && u_dut.est_req_ready[0] !== 1'b1;
    for (int k = 1; k < vtnr_pkg::NUM_REFS; k++)
    if (u_dut.est_req_valid[k] === 1'b1 && u_dut.est_req_ready[k] !== 1'b1) request_wait[3] = 1'b1;
    for (int k = 0; k < vtnr_pkg::NUM_REFS; k++)
    if (u_dut.warp_req_valid[k] === 1'b1 && u_dut.warp_req_ready[k] !== 1'b1)
      request_wait[5] = 1'b1;

    // reads outstanding before this edge, and answers in this cycle
    est_any     = est_open[0] != 0;
    est_answer  = u_dut.est_rsp_valid[0] === 1'b1;
    comp_any    = 1'b0;
    comp_answer = 1'b0;
    warp_any    = 1'b0;
    warp_answer = 1'b0;
    for (int k = 1; k < vtnr_pkg::NUM_REFS; k++) begin
      comp_any    = comp_any || est_open[k] != 0;
      comp_answer = comp_answer || u_dut.est_rsp_valid[k] === 1'b1;
    end
    for (int k = 0; k < vtnr_pkg::NUM_REFS; k++) begin
      warp_any    = warp_any || warp_open[k] != 0;
      warp_answer = warp_answer || u_dut.warp_rsp_valid[k] === 1'b1;
    end
    response_wait[2] = est_any && !est_answer;
    response_wait[3] = comp_any && !comp_answer;
    response_wait[5] = warp_any && !warp_answer;

    for (int k = 0; k < vtnr_pkg::NUM_REFS; k++) begin
      if (u_dut.est_req_valid[k] === 1'b1 && u_dut.est_req_ready[k] === 1'b1) est_open[k]++;
      if (u_dut.est_rsp_valid[k] === 1'b1 && est_open[k] != 0) est_open[k]--;
      if (u_dut.warp_req_valid[k] === 1'b1 && u_dut.warp_req_ready[k] === 1'b1) warp_open[k]++;
      if (u_dut.warp_rsp_valid[k] === 1'b1 && warp_open[k] != 0) warp_open[k]--;
    end

    unit_cycles++;
    for (int u = 0; u < UNIT_COUNT; u++) begin
      unit_waits[u][WAIT_INPUT] += in_wait[u];
      unit_waits[u][WAIT_OUTPUT] += out_wait[u];
      unit_waits[u][WAIT_CACHE] += post_wait[u] || request_wait[u] || response_wait[u];
      unit_waits[u][WAIT_POST] += post_wait[u];
      unit_waits[u][WAIT_REQUEST] += request_wait[u];
      unit_waits[u][WAIT_RESPONSE] += response_wait[u];
    end

    // marks at every first output pixel, the points the frame period uses
    if (m_if.tvalid === 1'b1 && m_if.tready === 1'b1 && m_if.tuser === 1'b1) begin
      unit_wait_marks.push_back(unit_waits);
      unit_cycle_marks.push_back(unit_cycles);
    end
  end
end
`endif

// One line per unit over the measured frame periods, or over the whole run
// when fewer frames came out.
function automatic void report_unit_waits(string label);
  wait_counts_t    first;
  wait_counts_t    last;
  longint unsigned cycles;
  string           span;
  int unsigned     skip = perf.skip_frames;

  if (unit_wait_marks.size() > skip + 1) begin
    first  = unit_wait_marks[skip];
    last   = unit_wait_marks[unit_wait_marks.size()-1];
    cycles = unit_cycle_marks[unit_cycle_marks.size()-1] - unit_cycle_marks[skip];
    span   = $sformatf("over %0d periods", unit_wait_marks.size() - 1 - skip);
  end else begin
    foreach (first[u, k]) first[u][k] = 0;
    last   = unit_waits;
    cycles = unit_cycles;
    span   = "over the whole run";
  end
  if (cycles == 0) begin
    $display("RESULT unit_wait %s no cycle counted FAIL", label);
    vtnr_tb_log::target_missed("unit waits: no cycle was counted");
    return;
  end
  for (int u = 0; u < UNIT_COUNT; u++) begin
    longint unsigned count[WAIT_KINDS];
    foreach (count[k]) count[k] = last[u][k] - first[u][k];
    $display(
        "RESULT unit_wait %s %-10s input %5.1f%% output %5.1f%% cache %5.1f%% (post %5.1f%% request %5.1f%% response %5.1f%%) of %0d cycles %s REPORTED",
        label, unit_names[u], 100.0 * count[WAIT_INPUT] / cycles,
        100.0 * count[WAIT_OUTPUT] / cycles, 100.0 * count[WAIT_CACHE] / cycles,
        100.0 * count[WAIT_POST] / cycles, 100.0 * count[WAIT_REQUEST] / cycles,
        100.0 * count[WAIT_RESPONSE] / cycles, cycles, span);
  end
endfunction
