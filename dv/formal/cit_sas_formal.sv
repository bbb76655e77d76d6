// Formal harness for tile-tag order, operand binding and buffer reuse of the core scheduler.
module cit_sas_formal
  import cit_pkg::*;
  import cit_sas_pkg::*;
(
    input logic                          clk,
    input logic                          env_post_valid,
    input post_kind_e                    env_post_kind,
    input logic       [             1:0] env_serve,
    input logic       [             1:0] env_last,
    input logic       [             1:0] env_qhalf_valid,
    input job_tag_t                      env_job_tag,
    input logic                          env_copy_done,
    input logic                          env_score_credit,
    input logic                          env_post_credit,
    input logic                          env_p_done,
    input logic       [NUM_JOB_TAGS-1:0] env_drain,
    input logic                          post_sas_block_ready,
    input logic       [             1:0] env_half_valid,
    input logic                          env_head_dim_128
);

  localparam int unsigned P_QUEUE_DEPTH = 4;
  localparam int unsigned ISSUE_SLOTS = 5;  // as in the bound checker

  typedef struct packed {
    logic            valid;
    mac_op_e         op;
    tile_tag_t       tag;
    logic [RG_W-1:0] row_group;
  } op_id_t;

  typedef struct packed {
    tile_tag_t       tag;
    logic [RG_W-1:0] row_group;
  } p_item_t;

  // RESET
  logic reset_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    reset_q <= 1'b0;
  end

  assign rst_n = !reset_q;

  // DRAIN
  // A drain, once raised, stays up for the length of the trace.
  logic [NUM_JOB_TAGS-1:0] drain_q;
  logic [NUM_JOB_TAGS-1:0] cmd_unit_drain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= '0;
    end else begin
      drain_q <= cmd_unit_drain;
    end
  end

  assign cmd_unit_drain = rst_n ? env_drain : '0;

  always_comb begin
    assume ((drain_q & ~cmd_unit_drain) == '0);
  end

  // INTAKE MODEL
  // Posts follow the traversal: a query block with its valid query halves, then KV tiles that each
  // serve open halves and may close them, and job ends between blocks. A post of a draining job is
  // dropped at the intake as in cit_sas_intake, and a dropped job end starts the next job. Claims
  // wait for the flow's free flags and the copy takes any time. The entry is offered in the cycle
  // of the loaded pulse, which the intake does three cycles later.
  typedef enum logic [1:0] {
    ENV_IDLE = 2'd0,
    ENV_COPY = 2'd1,
    ENV_PUSH = 2'd2
  } env_state_e;

  env_state_e env_state_q;
  post_kind_e env_kind_q;
  job_tag_t job_q;
  job_tag_t env_job_q;
  logic [1:0] env_serve_q;
  logic [1:0] env_first_q;
  logic [1:0] env_last_q;
  logic [1:0] env_qhalf_valid_q;
  logic in_block_q;
  logic [1:0] open_halves_q;
  logic [1:0] started_halves_q;
  logic q_claimed_q;
  logic k_claimed_q;
  logic v_claimed_q;
  logic bank_q;
  logic next_bank_q;
  tile_tag_t tile_tag_q;
  tile_tag_t next_tile_tag_q;
  logic [1:0] env_half_valid_q;
  logic env_head_dim_128_q;

  logic [1:0] flow_intake_q_free;
  logic [1:0] flow_intake_k_free;
  logic [1:0] flow_intake_v_free;
  logic intake_flow_q_claim_valid;
  logic intake_flow_k_claim_valid;
  logic intake_flow_v_claim_valid;
  logic intake_flow_q_loaded_valid;
  logic intake_flow_kv_loaded_valid;
  logic post_fire;
  logic post_drop;
  logic post_take;
  logic [1:0] closes;
  logic copy_fire;
  logic entry_push_ready;
  logic entry_push_valid;
  sas_entry_t entry_push;

  assign post_fire = (env_state_q == ENV_IDLE) && env_post_valid;
  assign post_drop = cmd_unit_drain[job_q];
  assign post_take = post_fire && !post_drop;
  assign closes = env_serve & env_last;
  assign intake_flow_q_claim_valid = (env_state_q == ENV_COPY) && (env_kind_q == POST_QBLOCK) &&
      !q_claimed_q && flow_intake_q_free[bank_q];
  assign intake_flow_k_claim_valid = (env_state_q == ENV_COPY) && (env_kind_q == POST_KVTILE) &&
      !k_claimed_q && flow_intake_k_free[tile_tag_q[0]];
  assign intake_flow_v_claim_valid = (env_state_q == ENV_COPY) && (env_kind_q == POST_KVTILE) &&
      !v_claimed_q && flow_intake_v_free[tile_tag_q[0]];
  assign copy_fire = (env_state_q == ENV_COPY) && env_copy_done &&
      ((env_kind_q == POST_QBLOCK) ? q_claimed_q : (k_claimed_q && v_claimed_q));
  assign intake_flow_q_loaded_valid = copy_fire && (env_kind_q == POST_QBLOCK);
  assign intake_flow_kv_loaded_valid = copy_fire && (env_kind_q == POST_KVTILE);
  assign entry_push_valid = (env_state_q == ENV_PUSH) || copy_fire;

  always_comb begin
    assume (env_post_kind != 2'd3);
    if (post_take && in_block_q) begin
      assume (env_post_kind == POST_KVTILE);
      assume ((env_serve != 2'b00) && ((env_serve & ~open_halves_q) == 2'b00));
    end
    if (post_take && !in_block_q) begin
      assume (env_post_kind != POST_KVTILE);
    end
    if (post_take && (env_post_kind == POST_QBLOCK)) begin
      assume (env_qhalf_valid != 2'b00);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_state_q        <= ENV_IDLE;
      env_kind_q         <= POST_QBLOCK;
      job_q              <= '0;
      env_job_q          <= '0;
      env_serve_q        <= '0;
      env_first_q        <= '0;
      env_last_q         <= '0;
      env_qhalf_valid_q  <= '0;
      in_block_q         <= 1'b0;
      open_halves_q      <= '0;
      started_halves_q   <= '0;
      q_claimed_q        <= 1'b0;
      k_claimed_q        <= 1'b0;
      v_claimed_q        <= 1'b0;
      bank_q             <= 1'b0;
      next_bank_q        <= 1'b0;
      tile_tag_q         <= '0;
      next_tile_tag_q    <= '0;
      env_half_valid_q   <= '0;
      env_head_dim_128_q <= 1'b0;
    end else begin
      if (post_fire && (env_post_kind == POST_JOBEND)) begin
        job_q <= env_job_tag;
      end
      if (post_fire && post_drop && (env_post_kind == POST_JOBEND)) begin
        in_block_q <= 1'b0;
      end
      if (post_take) begin
        env_kind_q  <= env_post_kind;
        env_job_q   <= job_q;
        env_state_q <= (env_post_kind == POST_JOBEND) ? ENV_PUSH : ENV_COPY;
        q_claimed_q <= 1'b0;
        k_claimed_q <= 1'b0;
        v_claimed_q <= 1'b0;
        if (env_post_kind == POST_QBLOCK) begin
          bank_q             <= next_bank_q;
          next_bank_q        <= !next_bank_q;
          in_block_q         <= 1'b1;
          open_halves_q      <= env_qhalf_valid;
          started_halves_q   <= '0;
          env_qhalf_valid_q  <= env_qhalf_valid;
          env_half_valid_q   <= env_half_valid;
          env_head_dim_128_q <= env_head_dim_128;
        end
        if (env_post_kind == POST_KVTILE) begin
          tile_tag_q       <= next_tile_tag_q;
          next_tile_tag_q  <= next_tile_tag_q + TILE_TAG_W'(1);
          env_serve_q      <= env_serve;
          env_first_q      <= env_serve & ~started_halves_q;
          env_last_q       <= closes;
          started_halves_q <= started_halves_q | env_serve;
          open_halves_q    <= open_halves_q & ~closes;
          in_block_q       <= (open_halves_q & ~closes) != 2'b00;
        end
      end
      if (intake_flow_q_claim_valid) begin
        q_claimed_q <= 1'b1;
      end
      if (intake_flow_k_claim_valid) begin
        k_claimed_q <= 1'b1;
      end
      if (intake_flow_v_claim_valid) begin
        v_claimed_q <= 1'b1;
      end
      if (copy_fire) begin
        env_state_q <= entry_push_ready ? ENV_IDLE : ENV_PUSH;
      end
      if ((env_state_q == ENV_PUSH) && entry_push_ready) begin
        env_state_q <= ENV_IDLE;
      end
    end
  end

  always_comb begin
    entry_push              = '0;
    entry_push.kind         = env_kind_q;
    entry_push.job_tag      = env_job_q;
    entry_push.tile_tag     = tile_tag_q;
    entry_push.bank         = bank_q;
    entry_push.serve        = env_serve_q;
    entry_push.first        = env_first_q;
    entry_push.last         = env_last_q;
    entry_push.qhalf_valid  = env_qhalf_valid_q;
    entry_push.head_dim_128 = env_head_dim_128_q;
    entry_push.half_valid   = env_half_valid_q;
    entry_push.key_valid    = '1;
  end

  // ENTRY QUEUE, AS IN cit_sas
  logic entry_dispatch_valid;
  sas_entry_t entry_dispatch_entry;
  logic dispatch_entry_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] entry_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cit_fifo #(
      .WIDTH($bits(sas_entry_t)),
      .DEPTH(2)
  ) u_entry_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(entry_push_valid),
      .push_ready(entry_push_ready),
      .push_data (entry_push),
      .pop_valid (entry_dispatch_valid),
      .pop_ready (dispatch_entry_ready),
      .pop_data  (entry_dispatch_entry),
      .count     (entry_count)
  );

  // UNITS UNDER PROOF
  logic flow_dispatch_score_avail;
  logic flow_dispatch_post_avail;
  logic dispatch_flow_score_take;
  logic dispatch_flow_post_take;
  logic dispatch_flow_p_claim_valid;
  tile_tag_t dispatch_flow_p_claim_tag;
  logic [RG_W-1:0] dispatch_flow_p_claim_row_group;
  job_tag_t dispatch_flow_p_claim_job;
  logic [1:0] flow_dispatch_p_free;
  logic [1:0][RG_COUNT_W-1:0] flow_dispatch_p_row_groups;
  logic flow_dispatch_quiet;
  logic dispatch_flow_op_fire;
  logic dispatch_flow_qk_fire;
  logic dispatch_flow_free_q_valid;
  logic dispatch_flow_free_q_bank;
  logic dispatch_flow_free_k_valid;
  logic dispatch_flow_free_v_valid;
  logic dispatch_flow_free_p_valid;
  logic dispatch_flow_free_parity;
  logic rfu_sas_score_credit;
  logic post_sas_credit;
  logic pquant_sas_row_valid;
  pquant_row_t pquant_sas_row;
  logic sas_fmcu_load_valid;
  fmcu_load_t sas_fmcu_load;
  logic sas_fmcu_beat_valid;
  fmcu_beat_t sas_fmcu_beat;
  logic issue_flow_tile_end;
  logic issue_flow_block_end;
  logic dispatch_issue_op_valid;
  sas_op_t dispatch_issue_op;
  logic issue_dispatch_op_ready;
  buf_state_e [1:0] flow_q_state;
  buf_state_e [1:0] flow_k_state;
  buf_state_e [1:0] flow_v_state;
  tile_tag_t [1:0] flow_k_tag;
  tile_tag_t [1:0] flow_v_tag;
  logic [1:0] flow_p_owned;
  tile_tag_t [1:0] flow_p_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  logic flow_score_full;
  logic flow_post_full;
  logic [NUM_JOB_TAGS-1:0] flow_sas_holds;
  logic [NUM_TILE_TAGS-1:0] flow_sas_tile_drop;
  logic [NUM_JOB_TAGS-1:0] dispatch_sas_holds;
  logic sas_post_block_valid;
  post_block_t sas_post_block;
  logic core_cmd_mac_active;
  logic issue_beat_parity_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  // Row updates only feed the per-tag job holds, which no property reads, so they are tied off.
  // A refunded Post credit is the same to the flow as a returned one.
  cit_sas_flow u_flow (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .rfu_sas_score_credit           (rfu_sas_score_credit),
      .post_sas_credit                (post_sas_credit),
      .dispatch_flow_score_take       (dispatch_flow_score_take),
      .dispatch_flow_post_take        (dispatch_flow_post_take),
      .core_sas_post_refund           (1'b0),
      .flow_dispatch_score_avail      (flow_dispatch_score_avail),
      .flow_dispatch_post_avail       (flow_dispatch_post_avail),
      .intake_flow_q_claim_valid      (intake_flow_q_claim_valid),
      .intake_flow_k_claim_valid      (intake_flow_k_claim_valid),
      .intake_flow_v_claim_valid      (intake_flow_v_claim_valid),
      .intake_flow_q_loaded_valid     (intake_flow_q_loaded_valid),
      .intake_flow_kv_loaded_valid    (intake_flow_kv_loaded_valid),
      .intake_flow_bank               (bank_q),
      .intake_flow_tile_tag           (tile_tag_q),
      .flow_intake_q_free             (flow_intake_q_free),
      .flow_intake_k_free             (flow_intake_k_free),
      .flow_intake_v_free             (flow_intake_v_free),
      .dispatch_flow_p_claim_valid    (dispatch_flow_p_claim_valid),
      .dispatch_flow_p_claim_tag      (dispatch_flow_p_claim_tag),
      .dispatch_flow_p_claim_row_group(dispatch_flow_p_claim_row_group),
      .dispatch_flow_p_claim_job      (dispatch_flow_p_claim_job),
      .pquant_sas_row_valid           (pquant_sas_row_valid),
      .pquant_sas_row                 (pquant_sas_row),
      .flow_dispatch_p_free           (flow_dispatch_p_free),
      .flow_dispatch_p_row_groups     (flow_dispatch_p_row_groups),
      .dispatch_flow_op_fire          (dispatch_flow_op_fire),
      .dispatch_flow_op_tag           (dispatch_issue_op.tag),
      .dispatch_flow_qk_fire          (dispatch_flow_qk_fire),
      .dispatch_flow_free_q_valid     (dispatch_flow_free_q_valid),
      .dispatch_flow_free_q_bank      (dispatch_flow_free_q_bank),
      .dispatch_flow_free_k_valid     (dispatch_flow_free_k_valid),
      .dispatch_flow_free_v_valid     (dispatch_flow_free_v_valid),
      .dispatch_flow_free_p_valid     (dispatch_flow_free_p_valid),
      .dispatch_flow_free_parity      (dispatch_flow_free_parity),
      .flow_dispatch_quiet            (flow_dispatch_quiet),
      .cmd_unit_drain                 (cmd_unit_drain),
      .rfu_sas_o_valid                (1'b0),
      .rfu_sas_o                      ('0),
      .rfu_post_o_valid               (1'b0),
      .rfu_post_o                     ('0),
      .flow_sas_holds                 (flow_sas_holds),
      .flow_sas_tile_drop             (flow_sas_tile_drop),
      .sas_fmcu_beat_valid            (sas_fmcu_beat_valid),
      .sas_fmcu_beat                  (sas_fmcu_beat),
      .issue_flow_tile_end            (issue_flow_tile_end),
      .issue_flow_block_end           (issue_flow_block_end),
      .flow_q_state                   (flow_q_state),
      .flow_k_state                   (flow_k_state),
      .flow_v_state                   (flow_v_state),
      .flow_k_tag                     (flow_k_tag),
      .flow_v_tag                     (flow_v_tag),
      .flow_p_owned                   (flow_p_owned),
      .flow_p_tag                     (flow_p_tag),
      .flow_score_full                (flow_score_full),
      .flow_post_full                 (flow_post_full)
  );

  cit_sas_dispatch u_dispatch (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .entry_dispatch_valid           (entry_dispatch_valid),
      .entry_dispatch_entry           (entry_dispatch_entry),
      .dispatch_entry_ready           (dispatch_entry_ready),
      .flow_dispatch_score_avail      (flow_dispatch_score_avail),
      .flow_dispatch_post_avail       (flow_dispatch_post_avail),
      .flow_dispatch_p_free           (flow_dispatch_p_free),
      .flow_dispatch_p_row_groups     (flow_dispatch_p_row_groups),
      .dispatch_flow_score_take       (dispatch_flow_score_take),
      .dispatch_flow_post_take        (dispatch_flow_post_take),
      .dispatch_flow_p_claim_valid    (dispatch_flow_p_claim_valid),
      .dispatch_flow_p_claim_tag      (dispatch_flow_p_claim_tag),
      .dispatch_flow_p_claim_row_group(dispatch_flow_p_claim_row_group),
      .dispatch_flow_p_claim_job      (dispatch_flow_p_claim_job),
      .cmd_unit_drain                 (cmd_unit_drain),
      .flow_dispatch_quiet            (flow_dispatch_quiet),
      .dispatch_flow_op_fire          (dispatch_flow_op_fire),
      .dispatch_flow_qk_fire          (dispatch_flow_qk_fire),
      .dispatch_flow_free_q_valid     (dispatch_flow_free_q_valid),
      .dispatch_flow_free_q_bank      (dispatch_flow_free_q_bank),
      .dispatch_flow_free_k_valid     (dispatch_flow_free_k_valid),
      .dispatch_flow_free_v_valid     (dispatch_flow_free_v_valid),
      .dispatch_flow_free_p_valid     (dispatch_flow_free_p_valid),
      .dispatch_flow_free_parity      (dispatch_flow_free_parity),
      .dispatch_sas_holds             (dispatch_sas_holds),
      .dispatch_issue_op_valid        (dispatch_issue_op_valid),
      .dispatch_issue_op              (dispatch_issue_op),
      .issue_dispatch_op_ready        (issue_dispatch_op_ready),
      .sas_post_block_valid           (sas_post_block_valid),
      .sas_post_block                 (sas_post_block),
      .post_sas_block_ready           (post_sas_block_ready)
  );

  logic issue_qbuf_rd_valid;
  logic issue_qbuf_rd_bank;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ROW_W-1:0] issue_qbuf_rd_row;
  logic [RG_W-1:0] issue_pbuf_rd_row_group;
  logic [DPU_W-1:0] issue_pbuf_rd_row;
  logic [KEY_W-1:0] issue_kbuf_rd_key;
  logic [KEY_W-1:0] issue_vbuf_rd_lane;
  /* verilator lint_on UNUSEDSIGNAL */
  logic issue_pbuf_rd_valid;
  logic issue_pbuf_rd_parity;
  logic issue_kbuf_rd_valid;
  logic issue_kbuf_rd_parity;
  logic issue_vbuf_rd_valid;
  logic issue_vbuf_rd_parity;
  logic issue_load_valid_s0;
  sas_op_t issue_load_op_s0;
  logic issue_beat_valid_s0;
  sas_op_t issue_beat_op_s0;

  // Buffer contents do not steer the scheduler, so the read data are tied off.
  cit_sas_issue u_issue (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .dispatch_issue_op_valid(dispatch_issue_op_valid),
      .dispatch_issue_op      (dispatch_issue_op),
      .issue_dispatch_op_ready(issue_dispatch_op_ready),
      .issue_qbuf_rd_valid    (issue_qbuf_rd_valid),
      .issue_qbuf_rd_bank     (issue_qbuf_rd_bank),
      .issue_qbuf_rd_row      (issue_qbuf_rd_row),
      .qbuf_issue_row         ('0),
      .qbuf_issue_scales      ('0),
      .issue_pbuf_rd_valid    (issue_pbuf_rd_valid),
      .issue_pbuf_rd_parity   (issue_pbuf_rd_parity),
      .issue_pbuf_rd_row_group(issue_pbuf_rd_row_group),
      .issue_pbuf_rd_row      (issue_pbuf_rd_row),
      .pbuf_issue_words       ('0),
      .issue_kbuf_rd_valid    (issue_kbuf_rd_valid),
      .issue_kbuf_rd_parity   (issue_kbuf_rd_parity),
      .issue_kbuf_rd_key      (issue_kbuf_rd_key),
      .kbuf_issue_row         ('0),
      .kbuf_issue_scales      ('0),
      .issue_vbuf_rd_valid    (issue_vbuf_rd_valid),
      .issue_vbuf_rd_parity   (issue_vbuf_rd_parity),
      .issue_vbuf_rd_lane     (issue_vbuf_rd_lane),
      .vbuf_issue_lanes       ('0),
      .vbuf_issue_scales      ('0),
      .vbuf_issue_mids        ('0),
      .sas_fmcu_load_valid    (sas_fmcu_load_valid),
      .sas_fmcu_load          (sas_fmcu_load),
      .sas_fmcu_beat_valid    (sas_fmcu_beat_valid),
      .sas_fmcu_beat          (sas_fmcu_beat),
      .core_cmd_mac_active    (core_cmd_mac_active),
      .issue_flow_tile_end    (issue_flow_tile_end),
      .issue_flow_block_end   (issue_flow_block_end),
      .issue_load_valid_s0    (issue_load_valid_s0),
      .issue_load_op_s0       (issue_load_op_s0),
      .issue_beat_valid_s0    (issue_beat_valid_s0),
      .issue_beat_op_s0       (issue_beat_op_s0),
      .issue_beat_parity_s1   (issue_beat_parity_s1)
  );

  // RETIREMENT MODEL
  // An operation retires FMCU_LATENCY cycles after its last beat leaves the scheduler, when the FMCU
  // result of that beat comes out.
  op_id_t [FMCU_LATENCY-1:0] retire_pipe_q;
  op_id_t retire_in;
  op_id_t retired;

  assign retire_in = '{
          valid: sas_fmcu_beat_valid && sas_fmcu_beat.side.last_beat,
          op: sas_fmcu_beat.side.op,
          tag: sas_fmcu_beat.side.tag,
          row_group: RG_W'(sas_fmcu_beat.side.row_group)
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_pipe_q <= '0;
    end else begin
      retire_pipe_q <= {retire_pipe_q[FMCU_LATENCY-2:0], retire_in};
    end
  end

  assign retired = retire_pipe_q[FMCU_LATENCY-1];

  // RFU AND POST MODEL
  // P rows of a row group follow the retirement of its QK operation in order, and a score credit
  // comes back no earlier than the P rows of its row group.
  p_item_t [P_QUEUE_DEPTH-1:0] p_queue_q;
  logic [2:0] p_count_q;
  logic [2:0] p_done_unpaid_q;
  logic [2:0] post_owed_q;
  logic qk_retired;
  logic p_deliver;

  assign qk_retired = retired.valid && (retired.op == OP_QK);
  assign p_deliver = env_p_done && (p_count_q != '0);
  assign rfu_sas_score_credit = env_score_credit && (p_done_unpaid_q != '0);
  assign post_sas_credit = env_post_credit && (post_owed_q != '0);

  always_comb begin
    pquant_sas_row = '0;
    pquant_sas_row.tag = p_queue_q[0].tag;
    pquant_sas_row.row_group = 4'(p_queue_q[0].row_group);
    pquant_sas_row.last = 1'b1;
  end

  assign pquant_sas_row_valid = p_deliver;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_queue_q       <= '0;
      p_count_q       <= '0;
      p_done_unpaid_q <= '0;
      post_owed_q     <= '0;
    end else begin
      if (p_deliver) begin
        p_queue_q <= {p_item_t'('0), p_queue_q[P_QUEUE_DEPTH-1:1]};
      end
      if (qk_retired) begin
        p_queue_q[3'(p_count_q)-3'(p_deliver)] <= '{
            tag: retired.tag,
            row_group: retired.row_group
        };
      end
      p_count_q <= p_count_q + 3'(qk_retired) - 3'(p_deliver);
      p_done_unpaid_q <= p_done_unpaid_q + 3'(p_deliver) - 3'(rfu_sas_score_credit);
      post_owed_q <= post_owed_q + 3'(dispatch_flow_post_take) - 3'(post_sas_credit);
    end
  end

  // PROPERTIES
  // The properties are those of the bound checker, read here with the same source.
  cit_sas_order_checker u_checker (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .intake_dispatch_entry_valid(entry_push_valid),
      .dispatch_intake_entry_ready(entry_push_ready),
      .intake_dispatch_entry      (entry_push),
      .entry_dispatch_valid       (entry_dispatch_valid),
      .dispatch_entry_ready       (dispatch_entry_ready),
      .entry_dispatch_entry       (entry_dispatch_entry),
      .dispatch_issue_op_valid    (dispatch_issue_op_valid),
      .issue_dispatch_op_ready    (issue_dispatch_op_ready),
      .dispatch_issue_op          (dispatch_issue_op),
      .dispatch_flow_p_claim_valid(dispatch_flow_p_claim_valid),
      .dispatch_flow_p_claim_tag  (dispatch_flow_p_claim_tag),
      .dispatch_flow_free_q_valid (dispatch_flow_free_q_valid),
      .dispatch_flow_free_q_bank  (dispatch_flow_free_q_bank),
      .dispatch_flow_free_k_valid (dispatch_flow_free_k_valid),
      .dispatch_flow_free_v_valid (dispatch_flow_free_v_valid),
      .dispatch_flow_free_p_valid (dispatch_flow_free_p_valid),
      .dispatch_flow_free_parity  (dispatch_flow_free_parity),
      .cmd_unit_drain             (cmd_unit_drain),
      .issue_load_valid_s0        (issue_load_valid_s0),
      .issue_load_op_s0           (issue_load_op_s0),
      .issue_beat_op_s0           (issue_beat_op_s0),
      .issue_qbuf_rd_valid        (issue_qbuf_rd_valid),
      .issue_qbuf_rd_bank         (issue_qbuf_rd_bank),
      .issue_pbuf_rd_valid        (issue_pbuf_rd_valid),
      .issue_pbuf_rd_parity       (issue_pbuf_rd_parity),
      .issue_kbuf_rd_valid        (issue_kbuf_rd_valid),
      .issue_kbuf_rd_parity       (issue_kbuf_rd_parity),
      .issue_vbuf_rd_valid        (issue_vbuf_rd_valid),
      .issue_vbuf_rd_parity       (issue_vbuf_rd_parity),
      .sas_fmcu_load_valid        (sas_fmcu_load_valid),
      .sas_fmcu_load              (sas_fmcu_load),
      .sas_fmcu_beat_valid        (sas_fmcu_beat_valid),
      .sas_fmcu_beat              (sas_fmcu_beat),
      .flow_q_state               (flow_q_state),
      .flow_k_state               (flow_k_state),
      .flow_v_state               (flow_v_state),
      .flow_k_tag                 (flow_k_tag),
      .flow_v_tag                 (flow_v_tag),
      .flow_p_owned               (flow_p_owned),
      .flow_p_tag                 (flow_p_tag),
      .flow_dispatch_p_row_groups (flow_dispatch_p_row_groups),
      .flow_intake_q_free         (flow_intake_q_free),
      .flow_intake_k_free         (flow_intake_k_free),
      .flow_intake_v_free         (flow_intake_v_free),
      .flow_dispatch_p_free       (flow_dispatch_p_free),
      .entry_queue_count          (entry_count),
      .entry_queue_read_ptr       (u_entry_queue.read_ptr),
      .entry_queue_write_ptr      (u_entry_queue.write_ptr),
      .entry_queue_entries        (u_entry_queue.entries),
      .dispatch_qk_active         (u_dispatch.qk_active_q),
      .dispatch_qk_next           (u_dispatch.qk_next_q),
      .dispatch_pv_active         (u_dispatch.pv_active_q),
      .dispatch_pv_next           (u_dispatch.pv_next_q),
      .dispatch_block_pending     (u_dispatch.block_pending_q),
      .dispatch_block_bank        (u_dispatch.block_bank_q),
      .dispatch_block_job         (u_dispatch.block_tag_q),
      .dispatch_block_shown       (u_dispatch.block_shown_q),
      .pv_queue_count             (u_dispatch.pv_count),
      .pv_queue_read_ptr          (u_dispatch.u_pv_queue.read_ptr),
      .pv_queue_write_ptr         (u_dispatch.u_pv_queue.write_ptr),
      .pv_queue_push_ready        (u_dispatch.pv_push_ready),
      .pv_queue_entries           (u_dispatch.u_pv_queue.entries),
      .issue_next_valid           (u_issue.next_valid_q),
      .issue_next_op              (u_issue.next_op_q),
      .issue_beat_valid_s0        (issue_beat_valid_s0),
      .issue_beat_index_s0        (u_issue.beat_q),
      .issue_beat_valid_s1        (u_issue.beat_valid_s1),
      .issue_beat_side_s1         (u_issue.beat_side_s1),
      .issue_beat_tile_end_s1     (u_issue.beat_tile_end_s1),
      .issue_beat_block_end_s1    (u_issue.beat_block_end_s1),
      .issue_flow_tile_end        (issue_flow_tile_end),
      .issue_flow_block_end       (issue_flow_block_end),
      .flow_ops_count             (u_flow.ops_count_q),
      .flow_op_end                (u_flow.op_end_q),
      .flow_retire                (u_flow.retire_q)
  );

  // The RFU model never holds more P row groups than its queue.
  always_comb begin
    if (rst_n) begin
      assert (p_count_q <= 3'(P_QUEUE_DEPTH));
    end
  end

  // MODEL INVARIANTS
  // The intake model holds exactly the claims the flow shows as filling or loaded but not pushed,
  // and the RFU model holds the P rows of each P buffer in row-group order after the rows already
  // counted. These hold in every reachable state and close the induction over the models.
  logic env_holds_block;
  logic env_holds_tile;
  logic [1:0][RG_COUNT_W-1:0] p_expect;
  logic [1:0] p_order_ok;
  logic [1:0] p_end_ok;

  assign env_holds_block = (env_state_q != ENV_IDLE) && (env_kind_q == POST_QBLOCK);
  assign env_holds_tile = (env_state_q != ENV_IDLE) && (env_kind_q == POST_KVTILE);

  // Halves still open after the queue and the held post
  logic [1:0] env_context_open;
  logic env_context_bank;
  job_tag_t env_context_job;

  always_comb begin
    env_context_open = u_checker.entry_context_open;
    env_context_bank = u_checker.entry_context_bank;
    env_context_job  = u_checker.entry_context_job;
    if (env_holds_block) begin
      env_context_open = env_qhalf_valid_q;
      env_context_bank = bank_q;
      env_context_job  = env_job_q;
    end else if (env_holds_tile) begin
      env_context_open = u_checker.entry_context_open & ~(env_serve_q & env_last_q);
    end
  end

  always_comb begin
    p_expect = flow_dispatch_p_row_groups;
    p_order_ok = '1;
    for (int item = 0; item < P_QUEUE_DEPTH; item++) begin
      logic parity;
      parity = p_queue_q[item].tag[0];
      if (3'(item) < p_count_q) begin
        if (!flow_p_owned[parity] || (flow_p_tag[parity] != p_queue_q[item].tag) ||
            (p_expect[parity] != RG_COUNT_W'(p_queue_q[item].row_group))) begin
          p_order_ok[parity] = 1'b0;
        end
        p_expect[parity] = p_expect[parity] + RG_COUNT_W'(1);
      end
    end
    for (int stage = FMCU_LATENCY - 1; stage >= 0; stage--) begin
      logic parity;
      parity = u_checker.retire_slot[stage].id.tag[0];
      if (u_checker.retire_slot[stage].valid && (u_checker.retire_slot[stage].id.op == OP_QK)) begin
        if (p_expect[parity] != RG_COUNT_W'(u_checker.retire_slot[stage].id.row_group)) begin
          p_order_ok[parity] = 1'b0;
        end
        p_expect[parity] = p_expect[parity] + RG_COUNT_W'(1);
      end
    end
    for (int slot = ISSUE_SLOTS - 1; slot >= 0; slot--) begin
      logic parity;
      parity = u_checker.issue_slot[slot].id.tag[0];
      if (u_checker.issue_slot[slot].valid && (u_checker.issue_slot[slot].id.op == OP_QK)) begin
        if (p_expect[parity] != RG_COUNT_W'(u_checker.issue_slot[slot].id.row_group)) begin
          p_order_ok[parity] = 1'b0;
        end
        p_expect[parity] = p_expect[parity] + RG_COUNT_W'(1);
      end
    end
    for (int parity = 0; parity < 2; parity++) begin
      if (!flow_p_owned[parity]) begin
        p_end_ok[parity] = 1'b1;
      end else if (u_checker.qk_open_q && (u_checker.qk_tag_q == flow_p_tag[parity])) begin
        p_end_ok[parity] = p_expect[parity] == RG_COUNT_W'(u_checker.qk_next_q);
      end else begin
        p_end_ok[parity] = p_expect[parity] ==
            RG_COUNT_W'(last_served_row_group(u_checker.tile_serve_q[flow_p_tag[parity]][1])) +
            RG_COUNT_W'(1);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // Buffer claims
      for (int index = 0; index < 2; index++) begin
        assert (flow_q_state[index] != buf_state_e'(2'd3));
        assert (flow_k_state[index] != buf_state_e'(2'd3));
        assert (flow_v_state[index] != buf_state_e'(2'd3));
        assert ((flow_q_state[index] == BUF_FILL) == (env_holds_block &&
            (env_state_q == ENV_COPY) && q_claimed_q && (bank_q == 1'(index))));
        assert (((flow_q_state[index] == BUF_READY) && !u_checker.q_live_q[index]) ==
            (env_holds_block && (env_state_q == ENV_PUSH) && (bank_q == 1'(index))));
        assert ((flow_k_state[index] == BUF_FILL) == (env_holds_tile &&
            (env_state_q == ENV_COPY) && k_claimed_q && (tile_tag_q[0] == 1'(index))));
        assert (((flow_k_state[index] == BUF_READY) && !u_checker.k_live_q[index]) ==
            (env_holds_tile && (env_state_q == ENV_PUSH) && (tile_tag_q[0] == 1'(index))));
        assert ((flow_v_state[index] == BUF_FILL) == (env_holds_tile &&
            (env_state_q == ENV_COPY) && v_claimed_q && (tile_tag_q[0] == 1'(index))));
        assert (((flow_v_state[index] == BUF_READY) && !u_checker.v_live_q[index]) ==
            (env_holds_tile && (env_state_q == ENV_PUSH) && (tile_tag_q[0] == 1'(index))));
      end
      if (env_holds_block && ((env_state_q == ENV_PUSH) || q_claimed_q)) begin
        assert (!u_checker.q_live_q[bank_q]);
      end
      if (env_holds_tile && ((env_state_q == ENV_PUSH) || k_claimed_q)) begin
        assert (!u_checker.k_live_q[tile_tag_q[0]] && (flow_k_tag[tile_tag_q[0]] == tile_tag_q));
      end
      if (env_holds_tile && ((env_state_q == ENV_PUSH) || v_claimed_q)) begin
        assert (!u_checker.v_live_q[tile_tag_q[0]] && (flow_v_tag[tile_tag_q[0]] == tile_tag_q));
      end

      // Tile tags
      if (env_holds_tile) begin
        assert (tile_tag_q == u_checker.push_tag_q + TILE_TAG_W'(1));
        assert (next_tile_tag_q == u_checker.push_tag_q + TILE_TAG_W'(2));
      end else begin
        assert (next_tile_tag_q == u_checker.push_tag_q + TILE_TAG_W'(1));
      end

      // Posts and blocks
      assert (env_kind_q != post_kind_e'(2'd3));
      assert (env_state_q != env_state_e'(2'd3));
      if ((env_state_q != ENV_IDLE) && (env_kind_q == POST_JOBEND)) begin
        assert ((env_state_q == ENV_PUSH) && !in_block_q);
      end
      if (env_holds_tile) begin
        assert ((u_checker.entry_context_bank == bank_q) &&
                (u_checker.entry_context_job == env_job_q) &&
                (((env_serve_q & ~u_checker.entry_context_open) == 2'b00) ||
                 cmd_unit_drain[env_job_q]));
      end
      if (in_block_q) begin
        assert ((env_context_bank == bank_q) && (env_context_job == job_q) &&
                (((env_context_open == open_halves_q) && (open_halves_q != 2'b00)) ||
                 cmd_unit_drain[job_q]));
      end
      if (env_holds_block) begin
        assert ((env_job_q == job_q) && (env_qhalf_valid_q != 2'b00));
      end
      if (env_holds_tile) begin
        assert ((env_job_q == job_q) && (env_serve_q != 2'b00) &&
            ((env_last_q & ~env_serve_q) == 2'b00));
      end

      // P rows
      assert (p_order_ok == '1);
      assert (p_end_ok == '1);
      assert (u_flow.p_pending_q == 4'(p_count_q) + 4'(u_checker.slot_qk_parity_count[0]) +
          4'(u_checker.slot_qk_parity_count[1]));
    end
  end

`ifdef FORMAL_COVER
  // Copies end at once and the RFU and Post answer at once, so the covers need fewer steps. Drains
  // stay free.
  always_comb begin
    assume (env_copy_done && env_p_done && env_score_credit && env_post_credit &&
            post_sas_block_ready);
  end

  always_comb begin
    if (rst_n) begin
      // a KV tile that serves only query half 1
      cover (dispatch_flow_p_claim_valid && (dispatch_issue_op.row_group != '0));
      // the last beat of a QK pass retires and frees its K buffer
      cover (u_flow.retire_qk);
      // a tile dropped by a drain before its first QK row group
      cover (dispatch_flow_free_k_valid && !dispatch_flow_free_p_valid);
      // the K buffer of tile 0 claimed again for tile 2
      cover (intake_flow_k_claim_valid && (tile_tag_q == 2'd2));
      // the first PV row group
      cover (u_checker.pv_fire);
      // the last beat of a PV pass retires and frees its V and P buffers
      cover (u_flow.retire_pv);
      // a tile dropped by a drain after its first QK row group
      cover (dispatch_flow_free_k_valid && dispatch_flow_free_p_valid);
      // a PV pass dropped by a drain
      cover (dispatch_flow_free_v_valid && !dispatch_flow_free_k_valid);
    end
  end
`endif

endmodule
