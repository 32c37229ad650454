// =============================================================================
// tb_qm_adm.sv : admission alone, reserve changes under a decision
// =============================================================================

module tb_qm_adm;
  import zt_pkg::*;
  import zt_qm_pkg::*;

  localparam int CELLS = 16;
  localparam int STORES = 4;
  localparam int POOL = CELLS - STORES;
  localparam int RESERVE = 12;
  localparam int SMALL_LEN = 384;
  localparam int LARGE_LEN = 768;
  localparam int SMALL_PORT = 0;
  localparam int LARGE_PORT = 1;
  localparam int OFFSETS = 12;

  logic                             clk;
  logic                             rst_n;
  qcfg_t     [NUM_QUEUES:0]         qcfg;
  port_cfg_t [NUM_BPORTS-1:0]       port_cfg;
  dec_t                             dec;
  logic                             dec_ready;
  logic      [NUM_BPORTS-1:0]       drop_no_cell;

  int                               errors;
  int                               refused;

  initial clk = 1'b0;
  always #8 clk = ~clk;

  // ===========================================================================
  // Admission at a reduced buffer
  // ===========================================================================

  zt_qm_adm #(
      .NUM_CELLS(CELLS),
      .PRE_CELLS(STORES)
  ) u_adm (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_ready       (1'b1),
      .i_qcfg        (qcfg),
      .i_port_cfg    (port_cfg),
      .i_dec         (dec),
      .o_dec_ready   (dec_ready),
      .o_note        (),
      .o_dec_we      (),
      .o_dec_id      (),
      .o_dec_data    (),
      .o_drop_no_cell(drop_no_cell),
      .o_drop_tc     (),
      .i_rel         ('0),
      .o_rel_gnt     (),
      .i_prog        ('0),
      .i_prog_end    ('0),
      .i_fin         ('0),
      .i_stat_req    ('0),
      .i_stat_id     ('0),
      .i_stat_data   ('0),
      .o_stat_gnt    (),
      .i_walk_rel    ('0),
      .i_free_count  ('1),
      .i_owed        ('0),
      .i_pop         ('0),
      .i_pop_tc      ('0),
      .o_head        (),
      .i_rel_cur     ('0),
      .i_rel_fin     ('0),
      .i_ecnt_req    ('0),
      .i_ecnt_id     ('0),
      .o_ecnt_gnt    (),
      .o_ecnt_done   (),
      .o_ecnt_last   (),
      .o_qhead       (),
      .o_stat        ()
  );

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n && drop_no_cell[LARGE_PORT]) begin
      refused++;
    end
  end

  task automatic send(input int port, input int tc, input int id);
    dec        = '0;
    dec.valid  = 1'b1;
    dec.in_port = PORT_W'(port);
    dec.dest   = NUM_BPORTS'(1 << port);
    dec.tc     = TC_W'(tc);
    dec.id     = CELL_W'(id);
    @(posedge clk);
    while (!dec_ready) begin
      @(posedge clk);
    end
    #1 dec = '0;
  endtask

  // A copy of SMALL_LEN fits its queue's reserve of 12 cells, and the reserve
  // is lowered to 0 in the cycle after admission takes it. The copy of
  // LARGE_LEN that follows needs 12 cells of a pool whose free count is then
  // 12 less the small copy's 6 cells above its reserve, so it is refused
  // whatever its offset.
  initial begin
    errors = 0;
    for (int offset = 0; offset < OFFSETS; offset++) begin
      rst_n    = 1'b0;
      dec      = '0;
      qcfg     = '0;
      port_cfg = '0;
      refused  = 0;
      for (int q = 0; q <= NUM_QUEUES; q++) begin
        qcfg[q].limit = '1;
      end
      qcfg[qidx(SMALL_PORT, TC_W'(1))].reserve = RESERVE_W'(RESERVE);
      port_cfg[SMALL_PORT].max_len = LEN_W'(SMALL_LEN);
      port_cfg[LARGE_PORT].max_len = LEN_W'(LARGE_LEN);
      repeat (3) @(posedge clk);
      #1 rst_n = 1'b1;

      wait (u_adm.reserve[qidx(SMALL_PORT, TC_W'(1))] == RESERVE_W'(RESERVE));
      repeat (8) @(posedge clk);
      #1;

      fork
        send(SMALL_PORT, 1, 1);
        begin
          @(posedge clk);
          #1 qcfg[qidx(SMALL_PORT, TC_W'(1))].reserve = '0;
        end
      join
      repeat (offset) @(posedge clk);
      #1;
      send(LARGE_PORT, 0, 2);
      repeat (12) @(posedge clk);

      if (refused != 1) begin
        $error("offset %0d: large copy refused %0d times, expected once (pool %0d)", offset,
               refused, POOL);
        errors++;
      end
    end

    if (errors == 0) begin
      $display("tb_qm_adm: PASS");
    end else begin
      $display("tb_qm_adm: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
