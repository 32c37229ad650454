// =============================================================================
// tb_psf_alternate.svh : two streams alternating on one lane
// =============================================================================

bit alt_active;
int alt_frames;
int alt_two_slots;

// Decisions taken while both slots of their lane hold loaded streams, counted
// from a thread of this case alone so that the other cases keep their random
// streams
task automatic alt_count_slots();
  while (alt_active) begin
    @(posedge clk);
    if (u_dut.dec_decide && u_dut.dec_need) begin
      int c;
      int n;
      c = zt_psf_pkg::LANE_SLOTS * int'(dec_in.in_port);
      n = 0;
      for (int k = 0; k < zt_psf_pkg::LANE_SLOTS; k++) begin
        if (u_dut.slot_ok[c+k] && (u_dut.slot_sh[c+k] == 80 || u_dut.slot_sh[c+k] == 81)) n++;
      end
      if (n == 2) alt_two_slots++;
    end
  end
endtask

// Frames of 64 to 100 bytes at the minimum spacing, alternating two stream
// handles. Each decision comes after the lookup of the frame behind it, which
// names the other stream, and often after its own frame's end.
task automatic alt_traffic(int lane, int count, int sh_a, int sh_b);
  for (int i = 0; i < count; i++) begin
    int s;
    s = new_frame(lane, int'($urandom_range(MIN_FRAME, 100)), 1'b1, i[0] ? sh_b : sh_a, 0);
    frames[s].lkp_delay = 1;
    frames[s].dec_delay = int'($urandom_range(22, 60));
    send_frame(s);
    alt_frames++;
  end
endtask

// Rewrites of both filters and both meters in use, with values that give
// every frame the same outcome and the same counts, so that only a hold can
// tell the old slot handling from the new
task automatic alt_rewrites(int sh_a, int sh_b, int meter_a, int meter_b);
  int round;
  round = 0;
  while (alt_active) begin
    write_filter(sh_a, flt(1, 1, 0, round % 2, 1500 + 18 * (round % 2), 1, meter_a, 0));
    write_meter(meter_a, 4096, 0, 200_000 + 1000 * (round % 3), 0, 1'b0, 1'b0, 1'b0);
    write_filter(sh_b, flt(1, 1, 0, (round + 1) % 2, 1518 - 18 * (round % 2), 1, meter_b, 0));
    write_meter(meter_b, 4096, 0, 150_000 + 1000 * (round % 3), 0, 1'b0, 1'b0, 1'b0);
    repeat (int'($urandom_range(0, 8))) @(negedge clk);
    round++;
  end
endtask

task automatic test_alternate();
  check_counters = 1;
  reg_write(R_SG_STATES, 32'hFFFF_FFFF);
  used_sh.delete();
  write_meter(40, 4096, 0, 200_000, 0, 1'b0, 1'b0, 1'b0);
  write_meter(41, 4096, 0, 150_000, 0, 1'b0, 1'b0, 1'b0);
  write_filter(80, flt(1, 1, 0, 0, 1500, 1, 40, 0));
  write_filter(81, flt(1, 1, 0, 1, 1518, 1, 41, 0));
  used_sh = '{80, 81};

  stalls        = 0;
  alt_frames    = 0;
  alt_two_slots = 0;
  alt_active = 1;
  fork
    alt_rewrites(80, 81, 40, 41);
    alt_count_slots();
  join_none
  for (int l = 0; l < LANES; l += 4) begin
    automatic int ll = l;
    fork
      alt_traffic(ll, 60, 80, 81);
    join_none
  end
  #1;
  while (lane_sum() != 0) @(negedge clk);
  wait_idle();
  alt_active = 0;
  wait fork;

  if (alt_frames != 180) fail($sformatf("alternate: %0d frames sent", alt_frames));
  if (stalls != 0) fail($sformatf("alternate: decisions held %0d cycles", stalls));
  if (alt_two_slots < 100)
    fail($sformatf("alternate: only %0d decisions met two loaded slots", alt_two_slots));
  $display("tb_psf: alternate frames %0d held cycles %0d two slots %0d", alt_frames, stalls,
           alt_two_slots);
endtask

// A decision of the case is never held once it is presented
a_alt_never_held :
assert property (@(posedge clk) disable iff (!rst_n)
  alt_active && dec_in.valid && dec_out_ready |-> dec_in_ready);
