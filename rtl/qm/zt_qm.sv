// =============================================================================
// zt_qm.sv : cut-through cell buffer and queue manager
// =============================================================================

module zt_qm
  import zt_pkg::*;
  import zt_qm_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    output logic                       o_ready,
    input  logic                       i_core_ready,
    input  timebus_t                   i_timebus,
    input  qcfg_t     [  NUM_QUEUES:0] i_qcfg,
    input  port_cfg_t [NUM_BPORTS-1:0] i_port_cfg,

    // Ingress
    input  rx_beat_t  [ NUM_PORTS-1:0] i_rx_beat,
    input  logic      [NUM_BPORTS-1:0] i_sdu_err,
    input  rx_stamp_t [ NUM_PORTS-1:0] i_rx_stamp,
    output rx_beat_t                   o_host_beat,
    output rx_stamp_t                  o_host_stamp,
    output htx_user_t                  o_host_user,
    output frame_id_t [NUM_BPORTS-1:0] o_frame_id,

    // Decisions
    input  dec_t i_dec,
    output logic o_dec_ready,

    // Egress
    output qhead_t    [NUM_PORTS-1:0][NUM_TC-1:0] o_qhead,
    input  eg_grant_t [NUM_PORTS-1:0]             i_grant,
    output eg_word_t  [NUM_PORTS-1:0]             o_eg_word,
    output desc_t     [NUM_PORTS-1:0]             o_eg_desc,
    input  logic      [NUM_PORTS-1:0]             i_eg_ready,

    // Host transmit stream
    input  logic                  i_htx_tvalid,
    output logic                  o_htx_tready,
    input  logic [          31:0] i_htx_tdata,
    input  logic [           3:0] i_htx_tkeep,
    input  logic                  i_htx_tlast,
    input  logic [HTX_USER_W-1:0] i_htx_tuser,

    // Host receive stream
    output logic                  o_hrx_tvalid,
    input  logic                  i_hrx_tready,
    output logic [          31:0] o_hrx_tdata,
    output logic [           3:0] o_hrx_tkeep,
    output logic                  o_hrx_tlast,
    output logic [HRX_USER_W-1:0] o_hrx_tuser,

    output port_evt_t  [NUM_BPORTS-1:0] o_evt,
    output class_evt_t [ NUM_PORTS-1:0] o_class_evt,
    output qm_stat_t                    o_stat
);

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  logic                                                    ready;

  rx_beat_t   [NUM_BPORTS-1:0]                             beat;
  rx_stamp_t  [NUM_BPORTS-1:0]                             stamp;
  rx_beat_t                                                host_beat;
  rx_stamp_t                                               host_stamp;

  bank_req_t  [NUM_BPORTS-1:0][ NUM_BANKS-1:0]             wr_req;
  logic       [NUM_BPORTS-1:0][ NUM_BANKS-1:0][WORD_W-1:0] wr_data;
  logic       [NUM_BPORTS-1:0][ NUM_BANKS-1:0]             wr_gnt;
  bank_req_t  [NUM_BPORTS-1:0]                             rd_req;
  logic       [NUM_BPORTS-1:0]                             rd_gnt;
  bank_req_t  [ NUM_BANKS-1:0][   NUM_REQ-1:0]             bank_req;
  logic       [ NUM_BANKS-1:0][NUM_BPORTS-1:0][WORD_W-1:0] bank_wdata;
  logic       [ NUM_BANKS-1:0][   NUM_REQ-1:0]             bank_gnt;
  logic       [ NUM_BANKS-1:0][    WORD_W-1:0]             bank_rdata;

  logic       [NUM_BPORTS-1:0]                             link_wr_req;
  logic       [NUM_BPORTS-1:0][    CELL_W-1:0]             link_wr_addr;
  logic       [NUM_BPORTS-1:0][    CELL_W-1:0]             link_wr_data;
  logic       [NUM_BPORTS-1:0]                             link_wr_gnt;
  logic       [NUM_BPORTS-1:0]                             link_rd_req;
  logic       [NUM_BPORTS-1:0][    CELL_W-1:0]             link_rd_addr;
  logic       [NUM_BPORTS-1:0]                             link_rd_gnt;
  logic       [    CELL_W-1:0]                             link_rd_data;

  logic       [NUM_BPORTS-1:0]                             alloc_req;
  logic       [NUM_BPORTS-1:0]                             alloc_pair;
  logic       [NUM_BPORTS-1:0]                             alloc_gnt;
  logic       [    CELL_W-1:0]                             alloc_id;
  logic       [    CELL_W-1:0]                             alloc_id2;
  logic                                                    alloc_two;
  logic       [  NUM_BPORTS:0]                             ret_req;
  logic       [  NUM_BPORTS:0][    CELL_W-1:0]             ret_id;
  logic       [  NUM_BPORTS:0]                             ret_gnt;
  logic       [      CELL_W:0]                             free_count;

  logic       [NUM_BPORTS-1:0]                             sof_req;
  logic       [NUM_BPORTS-1:0][    CELL_W-1:0]             sof_id;
  desc_sof_t  [NUM_BPORTS-1:0]                             sof_data;
  logic       [NUM_BPORTS-1:0]                             sof_gnt;
  logic       [NUM_BPORTS-1:0]                             stat_req;
  logic       [NUM_BPORTS-1:0][    CELL_W-1:0]             stat_id;
  desc_stat_t [NUM_BPORTS-1:0]                             stat_data;
  logic       [NUM_BPORTS-1:0]                             stat_gnt;

  wr_prog_t   [NUM_BPORTS-1:0]                             prog;
  wr_prog_t   [NUM_BPORTS-1:0]                             prog_end;
  wr_fin_t    [NUM_BPORTS-1:0]                             fin;
  dec_note_t  [NUM_BPORTS-1:0]                             note;
  rel_t       [NUM_BPORTS-1:0]                             wr_rel;
  logic       [NUM_BPORTS-1:0]                             wr_rel_gnt;
  job_t       [NUM_BPORTS-1:0]                             job;
  logic       [NUM_BPORTS-1:0][      TC_W-1:0]             job_tc;
  logic       [NUM_BPORTS-1:0]                             job_gnt;
  walk_rel_t                                               walk_rel;
  logic       [NUM_BPORTS-1:0][   STORE_W-1:0]             owed;
  logic       [NUM_BPORTS-1:0]                             nocell;
  logic       [NUM_BPORTS-1:0]                             wr_busy;

  logic                                                    dec_we;
  logic       [    CELL_W-1:0]                             dec_id;
  desc_dec_t                                               dec_data;
  logic       [NUM_BPORTS-1:0]                             drop_no_cell;
  logic       [      TC_W-1:0]                             drop_tc;

  logic       [NUM_BPORTS-1:0]                             start_req;
  logic       [NUM_BPORTS-1:0][    CELL_W-1:0]             start_id;
  logic       [NUM_BPORTS-1:0]                             start_gnt;
  desc_sof_t                                               sof_q;
  desc_dec_t                                               dec_q;

  logic       [NUM_BPORTS-1:0]                             pop;
  logic       [NUM_BPORTS-1:0][      TC_W-1:0]             pop_tc;
  head_info_t [NUM_BPORTS-1:0][    NUM_TC-1:0]             head;
  rd_rel_t    [NUM_BPORTS-1:0]                             rel_cur;
  rd_rel_t    [NUM_BPORTS-1:0]                             rel_fin;
  logic       [NUM_BPORTS-1:0]                             ecnt_req;
  logic       [NUM_BPORTS-1:0][    CELL_W-1:0]             ecnt_id;
  logic       [NUM_BPORTS-1:0]                             ecnt_gnt;
  logic       [NUM_BPORTS-1:0]                             ecnt_done;
  logic                                                    ecnt_last;

  eg_grant_t  [NUM_BPORTS-1:0]                             grant;
  eg_word_t   [NUM_BPORTS-1:0]                             word;
  desc_t      [NUM_BPORTS-1:0]                             desc;
  logic       [NUM_BPORTS-1:0]                             word_ready;

  logic                                                    host_word_ready;

  logic                                                    walk_ret_req;
  logic       [    CELL_W-1:0]                             walk_ret_id;

  assign o_ready = ready;

  // ===========================================================================
  // Host transmit adapter
  // ===========================================================================

  // The host stream has no gap between frames, so a new frame is taken in
  // only once the free list owes its writer no cell and the writer is not
  // ending the last frame.
  logic htx_ready;

  assign htx_ready = ready && i_core_ready && !(host_beat.valid && host_beat.eof) &&
                     (wr_busy[HOST_PORT] || !alloc_req[HOST_PORT]);


  zt_qm_htx u_htx (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_ready  (htx_ready),
      .i_timebus(i_timebus),
      .i_tvalid (i_htx_tvalid),
      .o_tready (o_htx_tready),
      .i_tdata  (i_htx_tdata),
      .i_tkeep  (i_htx_tkeep),
      .i_tlast  (i_htx_tlast),
      .i_tuser  (i_htx_tuser),
      .o_beat   (host_beat),
      .o_stamp  (host_stamp),
      .o_user   (o_host_user)
  );

  assign o_host_beat  = host_beat;
  assign o_host_stamp = host_stamp;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      beat[p]  = i_rx_beat[p];
      stamp[p] = i_rx_stamp[p];
    end
    beat[HOST_PORT]  = host_beat;
    stamp[HOST_PORT] = host_stamp;
  end

  // ===========================================================================
  // Writers
  // ===========================================================================

  for (genvar p = 0; p < NUM_BPORTS; p++) begin : g_wr
    zt_qm_wr #(
        .PORT(p)
    ) u_wr (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_ready     (ready),
        .i_beat      (beat[p]),
        .i_sdu_err   (i_sdu_err[p]),
        .i_stamp     (stamp[p]),
        .o_frame_id  (o_frame_id[p]),
        .o_bank_req  (wr_req[p]),
        .o_bank_data (wr_data[p]),
        .i_bank_gnt  (wr_gnt[p]),
        .o_link_req  (link_wr_req[p]),
        .o_link_addr (link_wr_addr[p]),
        .o_link_data (link_wr_data[p]),
        .i_link_gnt  (link_wr_gnt[p]),
        .o_alloc_req (alloc_req[p]),
        .o_alloc_pair(alloc_pair[p]),
        .i_alloc_gnt (alloc_gnt[p]),
        .i_alloc_id  (alloc_id),
        .i_alloc_id2 (alloc_id2),
        .i_alloc_two (alloc_two),
        .o_sof_req   (sof_req[p]),
        .o_sof_id    (sof_id[p]),
        .o_sof_data  (sof_data[p]),
        .i_sof_gnt   (sof_gnt[p]),
        .o_stat_req  (stat_req[p]),
        .o_stat_id   (stat_id[p]),
        .o_stat_data (stat_data[p]),
        .i_stat_gnt  (stat_gnt[p]),
        .o_prog      (prog[p]),
        .o_prog_end  (prog_end[p]),
        .o_fin       (fin[p]),
        .i_note      (note[p]),
        .o_rel       (wr_rel[p]),
        .i_rel_gnt   (wr_rel_gnt[p]),
        .o_owed      (owed[p]),
        .o_nocell    (nocell[p]),
        .o_busy      (wr_busy[p])
    );
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  // Each bank sees a writer's request for that bank and a reader's one
  // request, so it still holds at most one request per requester.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int p = 0; p < NUM_BPORTS; p++) begin
        bank_req[b][p]            = wr_req[p][b];
        bank_wdata[b][p]          = wr_data[p][b];
        bank_req[b][NUM_BPORTS+p] = rd_req[p];
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    zt_qm_bank #(
        .BANK(b)
    ) u_bank (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_req  (bank_req[b]),
        .i_wdata(bank_wdata[b]),
        .o_gnt  (bank_gnt[b]),
        .o_rdata(bank_rdata[b])
    );
  end

  always_comb begin
    rd_gnt = '0;
    for (int p = 0; p < NUM_BPORTS; p++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        wr_gnt[p][b] = bank_gnt[b][p];
        rd_gnt[p]    = rd_gnt[p] | bank_gnt[b][NUM_BPORTS+p];
      end
    end
  end

  // ===========================================================================
  // Free cells, links and descriptors
  // ===========================================================================

  assign ret_req[NUM_BPORTS] = walk_ret_req;
  assign ret_id[NUM_BPORTS]  = walk_ret_id;

  zt_qm_free u_free (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_ready     (ready),
      .i_alloc_req (alloc_req),
      .i_alloc_pair(alloc_pair),
      .o_alloc_gnt (alloc_gnt),
      .o_alloc_id  (alloc_id),
      .o_alloc_id2 (alloc_id2),
      .o_alloc_two (alloc_two),
      .i_ret_req   (ret_req),
      .i_ret_id    (ret_id),
      .o_ret_gnt   (ret_gnt),
      .o_free_count(free_count)
  );

  zt_qm_link #(
      .NUM_JOB(NUM_BPORTS)
  ) u_link (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_req  (link_wr_req),
      .i_wr_addr (link_wr_addr),
      .i_wr_data (link_wr_data),
      .o_wr_gnt  (link_wr_gnt),
      .i_rd_req  (link_rd_req),
      .i_rd_addr (link_rd_addr),
      .o_rd_gnt  (link_rd_gnt),
      .o_rd_data (link_rd_data),
      .i_job     (job),
      .i_job_tc  (job_tc),
      .o_job_gnt (job_gnt),
      .o_walk_rel(walk_rel),
      .o_ret_req (walk_ret_req),
      .o_ret_id  (walk_ret_id),
      .i_ret_gnt (ret_gnt[NUM_BPORTS])
  );

  zt_qm_desc u_desc (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_sof_req  (sof_req),
      .i_sof_id   (sof_id),
      .i_sof_data (sof_data),
      .o_sof_gnt  (sof_gnt),
      .i_dec_we   (dec_we),
      .i_dec_id   (dec_id),
      .i_dec_data (dec_data),
      .i_start_req(start_req),
      .i_start_id (start_id),
      .o_start_gnt(start_gnt),
      .o_sof_q    (sof_q),
      .o_dec_q    (dec_q)
  );

  // ===========================================================================
  // Admission and queues
  // ===========================================================================

  zt_qm_adm u_adm (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ready       (ready),
      .i_qcfg        (i_qcfg),
      .i_port_cfg    (i_port_cfg),
      .i_dec         (i_dec),
      .o_dec_ready   (o_dec_ready),
      .o_note        (note),
      .o_dec_we      (dec_we),
      .o_dec_id      (dec_id),
      .o_dec_data    (dec_data),
      .o_drop_no_cell(drop_no_cell),
      .o_drop_tc     (drop_tc),
      .i_rel         (wr_rel),
      .o_rel_gnt     (wr_rel_gnt),
      .i_prog        (prog),
      .i_prog_end    (prog_end),
      .i_fin         (fin),
      .i_stat_req    (stat_req),
      .i_stat_id     (stat_id),
      .i_stat_data   (stat_data),
      .o_stat_gnt    (stat_gnt),
      .i_walk_rel    (walk_rel),
      .i_free_count  (free_count),
      .i_owed        (owed),
      .i_pop         (pop),
      .i_pop_tc      (pop_tc),
      .o_head        (head),
      .i_rel_cur     (rel_cur),
      .i_rel_fin     (rel_fin),
      .i_ecnt_req    (ecnt_req),
      .i_ecnt_id     (ecnt_id),
      .o_ecnt_gnt    (ecnt_gnt),
      .o_ecnt_done   (ecnt_done),
      .o_ecnt_last   (ecnt_last),
      .o_qhead       (o_qhead),
      .o_stat        (o_stat)
  );

  // ===========================================================================
  // Readers
  // ===========================================================================

  always_comb begin
    grant = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      grant[p]     = i_grant[p];
      o_eg_word[p] = word[p];
      o_eg_desc[p] = desc[p];
    end
  end

  assign word_ready = {host_word_ready, i_eg_ready};

  for (genvar p = 0; p < NUM_BPORTS; p++) begin : g_rd
    zt_qm_rd #(
        .PORT(p)
    ) u_rd (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_ready     (ready),
        .i_grant     (grant[p]),
        .i_head      (head[p]),
        .o_pop       (pop[p]),
        .o_pop_tc    (pop_tc[p]),
        .i_prog      (prog),
        .i_prog_end  (prog_end),
        .i_fin       (fin),
        .o_start_req (start_req[p]),
        .o_start_id  (start_id[p]),
        .i_start_gnt (start_gnt[p]),
        .i_sof_q     (sof_q),
        .i_dec_q     (dec_q),
        .o_bank_req  (rd_req[p]),
        .i_bank_gnt  (rd_gnt[p]),
        .i_bank_rdata(bank_rdata),
        .o_link_req  (link_rd_req[p]),
        .o_link_addr (link_rd_addr[p]),
        .i_link_gnt  (link_rd_gnt[p]),
        .i_link_data (link_rd_data),
        .o_ret_req   (ret_req[p]),
        .o_ret_id    (ret_id[p]),
        .i_ret_gnt   (ret_gnt[p]),
        .o_rel_cur   (rel_cur[p]),
        .o_rel_fin   (rel_fin[p]),
        .o_ecnt_req  (ecnt_req[p]),
        .o_ecnt_id   (ecnt_id[p]),
        .i_ecnt_gnt  (ecnt_gnt[p]),
        .i_ecnt_done (ecnt_done[p]),
        .i_ecnt_last (ecnt_last),
        .o_job       (job[p]),
        .o_job_tc    (job_tc[p]),
        .i_job_gnt   (job_gnt[p]),
        .o_word      (word[p]),
        .o_desc      (desc[p]),
        .i_word_ready(word_ready[p])
    );
  end

  // ===========================================================================
  // Host receive adapter
  // ===========================================================================

  zt_qm_hrx u_hrx (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ready     (ready),
      .i_word      (word[HOST_PORT]),
      .i_desc      (desc[HOST_PORT]),
      .o_word_ready(host_word_ready),
      .o_tvalid    (o_hrx_tvalid),
      .i_tready    (i_hrx_tready),
      .o_tdata     (o_hrx_tdata),
      .o_tkeep     (o_hrx_tkeep),
      .o_tlast     (o_hrx_tlast),
      .o_tuser     (o_hrx_tuser)
  );

  // ===========================================================================
  // Events
  // ===========================================================================

  always_comb begin
    o_evt = '0;
    for (int p = 0; p < NUM_BPORTS; p++) begin
      o_evt[p].drop_no_cell = drop_no_cell[p] || nocell[p];
    end
  end

  // Copies refused at admission, by class. Transmitted frames by class are
  // counted from the egress path outside the buffer.
  always_comb begin
    o_class_evt = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_class_evt[p].drop[drop_tc] = drop_no_cell[p];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_htx_gated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ready |-> !o_htx_tready);

  a_free_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    free_count <= (CELL_W+1)'(NUM_CELLS - PRE_CELLS));
`endif

endmodule
