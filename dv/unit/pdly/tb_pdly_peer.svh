// =============================================================================
// tb_pdly_peer.svh : ideal link peer and grandmaster models
// =============================================================================

  // ===========================================================================
  // Link peer
  // ===========================================================================

  typedef enum int {
    F_NONE      = 0,
    F_DROP_RESP = 1,
    F_DROP_FU   = 2,
    F_DUP_RESP  = 3,
    F_BAD_SEQ   = 4,
    F_LATE      = 5,
    F_OTHER_ID  = 6,
    F_FU_FIRST  = 7
  } fault_e;

  // One exchange as the initiator under test sees it, in units of 2^-16 ns
  typedef struct {
    bit  good;
    real rtt;
    real turn;
    real phys;
    real t4;
    real resp_time;
    real tt;
  } exchange_t;

  class ideal_peer;
    real         link_ns;
    real         ppm;
    real         peer0_ns;
    bit          two_step;
    real         quant_ns;
    logic [79:0] id;

    function new(real link, real rate_ppm, bit two, real quant);
      link_ns  = link;
      ppm      = rate_ppm;
      two_step = two;
      quant_ns = quant;
      peer0_ns = 2.999_990e9;
      id       = PEER_ID;
    endfunction

    function real peer_time(real t);
      return peer0_ns + t * (1.0 + ppm * 1.0e-6);
    endfunction

    // Receive stamp error, uniform within the bound
    function real rx_error();
      if (quant_ns == 0.0) return 0.0;
      return (real'($urandom_range(0, 1_000_000)) / 1.0e6 * 2.0 - 1.0) * quant_ns;
    endfunction

    // Whole seconds and ns of a time, and the rest in 2^-16 ns
    function void split(input real x, output logic [79:0] ts, output longint frac);
      real sec;
      real ns;
      sec  = $floor(x / 1.0e9);
      ns   = $floor(x - sec * 1.0e9);
      ts   = {48'(longint'(sec)), 32'(longint'(ns))};
      frac = longint'($floor((x - sec * 1.0e9 - ns) * SUB + 0.5));
    endfunction
  endclass

  // Answers one Pdelay_Req of the port under test that left at true time t1,
  // posts the records and returns the exchange as the initiator sees it
  task automatic peer_answer(input ideal_peer peer, input int p, input real t1,
                             input stamp_t t1_stamp, input logic [15:0] seq,
                             input fault_e fault, input int timeout_cycles,
                             output exchange_t x);
    real         t2_true;
    real         t2_peer;
    real         t3_true;
    real         t3_peer;
    real         t4_true;
    real         tt;
    stamp_t      t4;
    logic [79:0] t2_ts;
    logic [79:0] t3_ts;
    longint      t2_frac;
    longint      t3_frac;
    longint      c1;
    longint      c2;
    longint      due;
    ptp_rec_t    resp;
    ptp_rec_t    fu;

    tt      = 2000.0 + real'($urandom_range(0, 18000));
    t2_true = t1 + peer.link_ns;
    t2_peer = peer.peer_time(t2_true) + peer.rx_error();
    t3_true = t2_true + tt;
    t3_peer = peer.peer_time(t3_true);
    t4_true = t3_true + peer.link_ns;
    t4      = rc_at(t4_true + peer.rx_error());
    peer.split(t2_peer, t2_ts, t2_frac);
    peer.split(t3_peer, t3_ts, t3_frac);

    resp              = '0;
    resp.msg_type     = PTP_PDELAY_RESP;
    resp.seq_id       = seq;
    resp.src_port_id  = peer.id;
    resp.req_port_id  = {CLOCK_ID, 16'(p + 1)};
    resp.stamp.rc     = t4;
    resp.stamp.rr_acc = 48'h5555;
    fu                = resp;
    fu.msg_type       = PTP_PDELAY_RESP_FU;

    if (peer.two_step) begin
      // Fractions of t2 and t3 ride in the two correctionFields
      c1             = -t2_frac;
      c2             = t3_frac;
      resp.flags     = 16'h0200;
      resp.body_ts   = t2_ts;
      resp.corr      = 64'(c1);
      fu.body_ts     = t3_ts;
      fu.corr        = 64'(c2);
      x.turn         = real'(longint'(t3_ts[31:0]) - longint'(t2_ts[31:0]) +
                             1_000_000_000 * (longint'(t3_ts[79:32]) - longint'(t2_ts[79:32]))) *
                       SUB + real'(c1 + c2);
      x.resp_time    = (real'(t3_ts[79:32]) * 1.0e9 + real'(t3_ts[31:0])) * SUB + real'(c2);
    end else begin
      resp.corr   = 64'(longint'($floor((t3_peer - t2_peer) * SUB + 0.5)));
      x.turn      = real'(longint'(resp.corr));
      x.resp_time = 0.0;
    end

    x.good = (fault == F_NONE) || (fault == F_DUP_RESP && !peer.two_step) ||
             (fault == F_DROP_FU && !peer.two_step) || (fault == F_FU_FIRST && !peer.two_step);
    x.rtt  = (stamp_ns(t4) - stamp_ns(t1_stamp)) * SUB;
    x.phys = peer.link_ns * (1.0 + peer.ppm * 1.0e-6) * SUB;
    x.t4   = stamp_ns(t4) * SUB;
    x.tt   = tt;

    // The response reaches the record 36 cycles after its SFD
    due = longint'($ceil(t4_true / CYCLE_NS)) + 36;
    case (fault)
      F_DROP_RESP: ;
      F_DROP_FU: post_rec(p, due, resp);
      F_DUP_RESP: begin
        post_rec(p, due, resp);
        post_rec(p, due + 40, resp);
        if (peer.two_step) post_rec(p, due + 80, fu);
      end
      F_BAD_SEQ: begin
        resp.seq_id = seq + 1;
        fu.seq_id   = seq + 1;
        post_rec(p, due, resp);
        if (peer.two_step) post_rec(p, due + 40, fu);
      end
      F_LATE: begin
        post_rec(p, longint'(cycle) + timeout_cycles + 300, resp);
        if (peer.two_step) post_rec(p, longint'(cycle) + timeout_cycles + 340, fu);
      end
      F_OTHER_ID: begin
        resp.req_port_id[15:0] = 16'(p + 2);
        fu.req_port_id[15:0]   = 16'(p + 2);
        post_rec(p, due, resp);
        if (peer.two_step) post_rec(p, due + 40, fu);
      end
      F_FU_FIRST: begin
        if (peer.two_step) post_rec(p, due, fu);
        post_rec(p, due + 40, resp);
      end
      default: begin
        post_rec(p, due, resp);
        if (peer.two_step) post_rec(p, due + 40, fu);
      end
    endcase
  endtask

  // ===========================================================================
  // Grandmaster
  // ===========================================================================

  // Grandmaster time against true time, one rate per segment
  real gm_base_t = 0.0;
  real gm_base_ns = 1.5e9;
  real gm_ppm = 0.0;

  function automatic real gm_time(input real t);
    return gm_base_ns + (t - gm_base_t) * (1.0 + gm_ppm * 1.0e-6);
  endfunction

  task automatic gm_set_ppm(input real ppm);
    real now;
    now        = real'(cycle) * CYCLE_NS;
    gm_base_ns = gm_time(now);
    gm_base_t  = now;
    gm_ppm     = ppm;
  endtask

  // One Sync toward port p arriving in this cycle, two-step or not
  task automatic gm_sync(input int p, input logic [15:0] seq, input bit two_step);
    real         g;
    logic [79:0] ts;
    longint      frac;
    longint      cs;
    ptp_rec_t    sync;
    ptp_rec_t    fu;
    ideal_peer   helper;

    helper = new(0.0, 0.0, 1'b0, 0.0);
    g      = gm_time(real'(cycle) * CYCLE_NS);
    helper.split(g, ts, frac);
    sync              = '0;
    sync.msg_type     = PTP_SYNC;
    sync.seq_id       = seq;
    sync.src_port_id  = 80'h00AA_BBFF_FECC_DDEE_0001;
    sync.stamp.rc     = '{sec: timebus.rc.sec, ns: timebus.rc.ns, sub: timebus.rc.frac[31:16]};
    sync.stamp.rr_acc = timebus.rr_acc;
    if (two_step) begin
      cs            = longint'($urandom_range(0, 100_000));
      sync.flags    = 16'h0200;
      sync.corr     = 64'(cs);
      fu            = sync;
      fu.msg_type   = PTP_FOLLOW_UP;
      fu.flags      = '0;
      fu.body_ts    = ts;
      fu.corr       = 64'(frac - cs);
      post_rec(p, longint'(cycle) + 40, sync);
      post_rec(p, longint'(cycle) + 200, fu);
    end else begin
      sync.body_ts = ts;
      sync.corr    = 64'(frac);
      post_rec(p, longint'(cycle) + 40, sync);
    end
  endtask
