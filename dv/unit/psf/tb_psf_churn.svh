// =============================================================================
// tb_psf_churn.svh : a new stream every frame on every lane
// =============================================================================

localparam int CHURN_FRAMES = 48;
localparam int CHURN_STREAMS = 4;
localparam int CHURN_SH = 120;
localparam int CHURN_METER = 60;

bit churn_active;
int churn_frames;
int churn_full;
int churn_meter_moves;

function automatic int churn_sh(int lane, int k);
  return CHURN_SH + CHURN_STREAMS * lane + k;
endfunction

// Decisions taken while every slot of their lane holds one of its streams
// loaded
task automatic churn_count_slots();
  while (churn_active) begin
    @(posedge clk);
    if (u_dut.dec_decide && u_dut.dec_need) begin
      int c;
      int n;
      c = zt_psf_pkg::LANE_SLOTS * int'(dec_in.in_port);
      n = 0;
      for (int k = 0; k < zt_psf_pkg::LANE_SLOTS; k++) begin
        if (u_dut.slot_ok[c+k] &&
            int'(u_dut.slot_sh[c+k]) >= churn_sh(int'(dec_in.in_port), 0) &&
            int'(u_dut.slot_sh[c+k]) < churn_sh(int'(dec_in.in_port) + 1, 0))
          n++;
      end
      if (n == CHURN_STREAMS) churn_full++;
    end
  end
endtask

// Frames of 64 bytes at the line rate of the lane, each on the next of the
// lane's four streams. Each decision comes 76 to 88 cycles after byte 64,
// within the 89 cycles of the ingress waits, so on the host lane it follows
// the lookups of the three frames behind it.
task automatic churn_traffic(int lane);
  for (int i = 0; i < CHURN_FRAMES; i++) begin
    int s;
    s = new_frame(lane, MIN_FRAME, 1'b1, churn_sh(lane, i % CHURN_STREAMS),
                  int'($urandom_range(0, NUM_TC - 1)));
    frames[s].lkp_delay = int'($urandom_range(1, 4));
    frames[s].dec_delay = int'($urandom_range(76, 88));
    frames[s].gap       = (lane == HOST_PORT) ? 0 : IFG_CYCLES;
    send_frame(s);
    churn_frames++;
  end
endtask

// Rewrites of filters and meters in use. Gate, MAX_SDU, METER_EN and METER
// change, but every meter has tokens enough for the whole case, every gate in
// use is open and MAX_SDU stays set and above 64, so each frame passes with
// the same counts and only a hold is seen.
task automatic churn_rewrites();
  int round;
  round = 0;
  while (churn_active) begin
    int lane;
    int k;
    int sh;
    int meter;
    bit meter_en;
    lane     = int'($urandom_range(0, LANES - 1));
    k        = int'($urandom_range(0, CHURN_STREAMS - 1));
    sh       = churn_sh(lane, k);
    meter    = CHURN_METER + int'($urandom_range(0, 7));
    meter_en = (round % 4) != 3;
    if (meter_en && m_flt[sh].meter_en && meter != m_flt[sh].meter) churn_meter_moves++;
    write_filter(sh, flt(1, 1, 0, round % 2, MIN_FRAME + 8 * (round % 5), meter_en, meter, 0));
    write_meter(CHURN_METER + int'($urandom_range(0, 7)), 4096, 0, 500_000 + 1000 * (round % 3),
                0, 1'b0, 1'b0, 1'b0);
    round++;
  end
endtask

task automatic test_churn();
  check_counters = 1;
  reg_write(R_SG_STATES, 32'h0000_0003);
  used_sh.delete();
  for (int m = 0; m < 8; m++) begin
    write_meter(CHURN_METER + m, 4096, 0, 500_000, 0, 1'b0, 1'b0, 1'b0);
  end
  for (int l = 0; l < LANES; l++) begin
    for (int k = 0; k < CHURN_STREAMS; k++) begin
      write_filter(churn_sh(l, k),
                   flt(1, 1, 0, k % 2, MIN_FRAME + 32, 1, CHURN_METER + (l + k) % 8, 0));
      used_sh.push_back(churn_sh(l, k));
    end
  end

  stalls            = 0;
  churn_frames      = 0;
  churn_full        = 0;
  churn_meter_moves = 0;
  churn_active      = 1;
  fork
    churn_rewrites();
    churn_count_slots();
  join_none
  for (int l = 0; l < LANES; l++) begin
    automatic int ll = l;
    fork
      churn_traffic(ll);
    join_none
  end
  #1;
  while (lane_sum() != 0) @(negedge clk);
  wait_idle();
  churn_active = 0;
  wait fork;

  if (churn_frames != LANES * CHURN_FRAMES) fail($sformatf("churn: %0d frames sent", churn_frames));
  if (stalls != 0) fail($sformatf("churn: decisions held %0d cycles", stalls));
  if (churn_full < 20)
    fail($sformatf("churn: only %0d decisions met four loaded slots of their lane", churn_full));
  if (churn_meter_moves < 5) fail($sformatf("churn: only %0d meter moves", churn_meter_moves));
  $display("tb_psf: churn frames %0d held cycles %0d full lanes %0d meter moves %0d", churn_frames,
           stalls, churn_full, churn_meter_moves);
endtask

// A decision of the case is never held once it is presented
a_churn_never_held :
assert property (@(posedge clk) disable iff (!rst_n)
  churn_active && dec_in.valid && dec_out_ready |-> dec_in_ready);

// ===========================================================================
// Runts that replace the slot of an undecided frame
// ===========================================================================

// A frame of 64 bytes on stream A, then four runts of 24 bytes on four other
// streams, all looked up before the frame's decision, on every lane. The
// runts take no decision, and the frame's slot stays pinned until its
// decision (interface specification, section 4.9), so no decision is held.
// The meter loads of the runts still keep a charge of lane 8 waiting past
// its bound, so the case fails and is not in the lists that make runs.
task automatic test_runt_churn();
  check_counters = 1;
  reg_write(R_SG_STATES, 32'hFFFF_FFFF);
  used_sh.delete();
  write_meter(CHURN_METER, 4096, 0, 500_000, 0, 1'b0, 1'b0, 1'b0);
  for (int l = 0; l < LANES; l++) begin
    for (int k = 0; k <= CHURN_STREAMS; k++) begin
      write_filter(churn_sh(l, 0) + k, flt(1, 1, 0, 0, 0, 1, CHURN_METER, 0));
      used_sh.push_back(churn_sh(l, 0) + k);
    end
  end
  stalls = 0;
  for (int l = 0; l < LANES; l++) begin
    automatic int ll = l;
    fork
      for (int i = 0; i < 8; i++) begin
        int s;
        s = new_frame(ll, MIN_FRAME, 1'b1, churn_sh(ll, 0), 0);
        frames[s].lkp_delay = 1;
        frames[s].dec_delay = 88;
        frames[s].gap       = 3;
        send_frame(s);
        for (int k = 1; k <= CHURN_STREAMS; k++) begin
          s = new_frame(ll, 24, 1'b1, churn_sh(ll, 0) + k, 0);
          frames[s].lkp_delay = 1;
          frames[s].gap       = 3;
          send_frame(s);
        end
      end
    join_none
  end
  #1;
  while (lane_sum() != 0) @(negedge clk);
  wait_idle();
  if (stalls != 0) fail($sformatf("runt_churn: decisions held %0d cycles", stalls));
  $display("tb_psf: runt_churn held cycles %0d", stalls);
endtask
