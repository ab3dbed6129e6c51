// =============================================================================
// sdw_top.sv : Sandalwood-OBB order-book builder top level
// =============================================================================

module sdw_top
  import sdw_pkg::*;
(
  input  logic                clk,
  input  logic                rst_n,

  input  logic                s_axis_tvalid,
  output logic                s_axis_tready,
  input  logic [BeatW-1:0]    s_axis_tdata,

  output logic                m_axis_tvalid,
  input  logic                m_axis_tready,
  output logic [BeatW-1:0]    m_axis_tdata,
  output logic                m_axis_tlast,

  input  logic                psel,
  input  logic                penable,
  input  logic                pwrite,
  input  logic [ApbAddrW-1:0] paddr,
  input  logic [ApbDataW-1:0] pwdata,
  input  logic [3:0]          pstrb,
  input  logic [2:0]          pprot,
  output logic                pready,
  output logic [ApbDataW-1:0] prdata,
  output logic                pslverr,

  output logic                irq
);

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  logic                  ordtab_ingress_init_done;
  logic                  egress_ingress_room;
  logic                  sched_egress_wait_push;
  logic                  sched_egress_wait_pop;
  logic                  egress_sched_replay_room;
  logic                  ingress_egress_start;
  logic                  ingress_ordtab_valid_s0;
  event_t                ingress_ordtab_event_s0;
  epoch_t [NumBooks-1:0] ingress_epochs;
  stale_req_t            ordtab_ingress_stale;
  stale_req_t            sched_ingress_stale;
  logic [NumBooks-1:0]   ingress_regs_stale;
  logic                  ingress_regs_accept;
  logic                  ingress_regs_clear_wait;
  logic [NumBooks-1:0]   ordtab_ingress_clear_block;
  logic [15:0]           ordtab_regs_scrub_passes;

  logic                  ordtab_sched_sel_valid_s2;
  book_t                 ordtab_sched_sel_book_s2;
  logic                  ordtab_sched_valid_s3;
  level_event_t          ordtab_sched_event_s3;
  logic [StashIdxW:0]    ordtab_regs_stash_count;
  logic [StashIdxW:0]    ordtab_regs_stash_high;

  logic                  sched_ladder_sel_valid_s2;
  book_t                 sched_ladder_sel_book_s2;
  logic                  sched_ladder_op_valid_s3;
  ladder_op_t            sched_ladder_op_s3;
  logic                  sched_ladder_commit_s3;
  ladder_result_t        ladder_sched_result_s4;
  ladder_status_t [NumBookSides-1:0] ladder_sched_status;

  logic                  sched_egress_valid_s6;
  event_done_t           sched_egress_done_s6;
  logic                  sched_regs_refill;
  logic [NumBooks-1:0]   sched_ingress_block;
  logic                  sched_regs_slide;
  logic                  sched_regs_ovf_lost;

  // The slide side is probed by the testbench only, and the side busy flags
  // are already folded into the book busy flags the walk reads
  /* verilator lint_off UNUSEDSIGNAL */
  book_side_t            sched_regs_slide_side;
  logic [NumBookSides-1:0] sched_snap_side_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // Snapshot walk clients of the scheduler
  logic                  snap_sched_find_valid;
  book_side_t            snap_sched_find_side;
  key_t                  snap_sched_find_key;
  logic                  sched_snap_find_ready;
  logic                  sched_snap_find_valid_f3;
  logic [2:0]            sched_snap_find_num_f3;
  logic                  sched_snap_find_exhausted_f3;
  key_t [3:0]            sched_snap_find_keys_f3;
  logic                  snap_sched_read_valid;
  book_side_t            snap_sched_read_side;
  key_t                  snap_sched_read_key;
  logic                  sched_snap_read_ready;
  logic                  sched_snap_read_valid_r1;
  qty_t                  sched_snap_read_qty_r1;
  count_t                sched_snap_read_count_r1;
  logic                  snap_sched_ovf_valid;
  book_side_t            snap_sched_ovf_side;
  key_t                  snap_sched_ovf_key;
  logic                  sched_snap_ovf_ready;
  logic                  sched_snap_ovf_valid;
  ovf_result_t           sched_snap_ovf_result;
  logic [NumBookSides-1:0] sched_snap_anchor_valid;
  key_t [NumBookSides-1:0] sched_snap_anchor_key;
  logic [OvfIdxW:0]      sched_regs_ovf_high_water;
  // OVF_LEVEL reports the high water over event records, not the store's own
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OvfIdxW:0]      ovf_regs_high_water;
  /* verilator lint_on UNUSEDSIGNAL */

  // Snapshot requests
  logic                  regs_egress_snap_start;
  book_t                 regs_egress_snap_book;
  logic                  egress_regs_snap_busy;
  logic                  egress_regs_snap_done;

  // Overflow store
  logic                  sched_ovf_op_valid;
  ovf_op_t               sched_ovf_op;
  ovf_result_t           ovf_sched_result;
  logic                  ovf_sched_early_error;
  logic [OvfIdxW:0]      ovf_regs_occupancy;

  record_report_t        egress_regs_report;

  // Level store
  logic          sched_deep_a_valid_s4;
  logic          sched_deep_a_clear_s4;
  book_side_t    sched_deep_a_side_s4;
  level_change_t sched_deep_a_change_s4;
  logic          sched_deep_a_store_s4;
  qty_t          sched_deep_a_qty_s4;
  count_t        sched_deep_a_count_s4;
  qty_t          deep_sched_a_qty_s5;
  count_t        deep_sched_a_count_s5;
  logic          deep_sched_a_wrap_s5;
  logic          sched_deep_b_valid_s4;
  book_side_t    sched_deep_b_side_s4;
  level_change_t sched_deep_b_change_s4;
  logic          sched_deep_b_store_s4;
  qty_t          sched_deep_b_qty_s4;
  count_t        sched_deep_b_count_s4;
  qty_t          deep_sched_b_qty_s6;
  count_t        deep_sched_b_count_s6;
  logic          deep_sched_b_wrap_s6;
  summary_t   [NumBookSides-1:0] deep_sched_summary;
  logic          sched_deep_clear_valid;
  book_side_t    sched_deep_clear_side;
  summary_t      sched_deep_clear_mask;
  logic          sched_deep_leaf_valid;
  book_side_t    sched_deep_leaf_side;
  leaf_word_t [1:0] sched_deep_leaf_word;
  leaf_bits_t [1:0] deep_sched_leaf_bits_r1;
  logic          sched_deep_find_first_f0;
  logic          sched_deep_find_valid_f0;
  logic [3:0]    sched_deep_find_tag_f0;
  book_side_t    sched_deep_find_side_f0;
  key_t          sched_deep_find_key_f0;
  key_t          sched_deep_find_anchor_f0;
  logic          deep_sched_find_valid_f3;
  logic [3:0]    deep_sched_find_tag_f3;
  logic [2:0]    deep_sched_find_num_f3;
  logic          deep_sched_find_exhausted_f3;
  key_t [3:0]    deep_sched_find_keys_f3;
  logic          sched_deep_read_valid;
  book_side_t    sched_deep_read_side;
  key_t          sched_deep_read_key;
  logic          sched_deep_read_forward;
  logic          deep_sched_read_grant;
  bank_mask_t    deep_sched_read_bank_busy;
  logic          deep_sched_read_valid_r1;
  book_side_t    deep_sched_read_side_r1;
  qty_t          deep_sched_read_qty_r1;
  count_t        deep_sched_read_count_r1;

  // ---------------------------------------------------------------------------
  // Ingress
  // ---------------------------------------------------------------------------
  sdw_ingress u_ingress (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .s_axis_tvalid            (s_axis_tvalid),
    .s_axis_tready            (s_axis_tready),
    .s_axis_tdata             (s_axis_tdata),
    .ordtab_ingress_init_done   (ordtab_ingress_init_done),
    .ordtab_ingress_clear_block (ordtab_ingress_clear_block),
    .egress_ingress_room      (egress_ingress_room),
    .sched_ingress_block      (sched_ingress_block),
    .ingress_egress_start     (ingress_egress_start),
    .ingress_ordtab_valid_s0  (ingress_ordtab_valid_s0),
    .ingress_ordtab_event_s0  (ingress_ordtab_event_s0),
    .ingress_epochs           (ingress_epochs),
    .ordtab_ingress_stale     (ordtab_ingress_stale),
    .sched_ingress_stale      (sched_ingress_stale),
    .ingress_regs_stale       (ingress_regs_stale),
    .ingress_regs_accept      (ingress_regs_accept),
    .ingress_regs_clear_wait  (ingress_regs_clear_wait)
  );


  // ---------------------------------------------------------------------------
  // Order table
  // ---------------------------------------------------------------------------
  sdw_ordtab u_ordtab (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .ingress_ordtab_valid_s0   (ingress_ordtab_valid_s0),
    .ingress_ordtab_event_s0   (ingress_ordtab_event_s0),
    .ingress_ordtab_epochs     (ingress_epochs),
    .ingress_ordtab_stale_books(ingress_regs_stale),
    .ordtab_ingress_init_done  (ordtab_ingress_init_done),
    .ordtab_ingress_stale      (ordtab_ingress_stale),
    .ordtab_sched_sel_valid_s2 (ordtab_sched_sel_valid_s2),
    .ordtab_sched_sel_book_s2  (ordtab_sched_sel_book_s2),
    .ordtab_sched_valid_s3     (ordtab_sched_valid_s3),
    .ordtab_sched_event_s3     (ordtab_sched_event_s3),
    .ordtab_regs_stash_count   (ordtab_regs_stash_count),
    .ordtab_regs_stash_high    (ordtab_regs_stash_high),
    .ordtab_ingress_clear_block(ordtab_ingress_clear_block),
    .ordtab_regs_scrub_passes  (ordtab_regs_scrub_passes)
  );

  // ---------------------------------------------------------------------------
  // Level pipeline
  // ---------------------------------------------------------------------------
  sdw_sched u_sched (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .ingress_sched_start_s0       (ingress_ordtab_valid_s0),
    .ingress_sched_book_s0        (ingress_ordtab_event_s0.book),
    .ordtab_sched_sel_valid_s2    (ordtab_sched_sel_valid_s2),
    .ordtab_sched_sel_book_s2     (ordtab_sched_sel_book_s2),
    .ordtab_sched_valid_s3        (ordtab_sched_valid_s3),
    .ordtab_sched_event_s3        (ordtab_sched_event_s3),
    .sched_ladder_sel_valid_s2    (sched_ladder_sel_valid_s2),
    .sched_ladder_sel_book_s2     (sched_ladder_sel_book_s2),
    .sched_ladder_op_valid_s3     (sched_ladder_op_valid_s3),
    .sched_ladder_op_s3           (sched_ladder_op_s3),
    .sched_ladder_commit_s3       (sched_ladder_commit_s3),
    .ladder_sched_result_s4       (ladder_sched_result_s4),
    .ladder_sched_status          (ladder_sched_status),
    .sched_deep_a_valid_s4        (sched_deep_a_valid_s4),
    .sched_deep_a_clear_s4        (sched_deep_a_clear_s4),
    .sched_deep_a_side_s4         (sched_deep_a_side_s4),
    .sched_deep_a_change_s4       (sched_deep_a_change_s4),
    .sched_deep_a_store_s4        (sched_deep_a_store_s4),
    .sched_deep_a_qty_s4          (sched_deep_a_qty_s4),
    .sched_deep_a_count_s4        (sched_deep_a_count_s4),
    .deep_sched_a_qty_s5          (deep_sched_a_qty_s5),
    .deep_sched_a_count_s5        (deep_sched_a_count_s5),
    .deep_sched_a_wrap_s5         (deep_sched_a_wrap_s5),
    .sched_deep_b_valid_s4        (sched_deep_b_valid_s4),
    .sched_deep_b_side_s4         (sched_deep_b_side_s4),
    .sched_deep_b_change_s4       (sched_deep_b_change_s4),
    .sched_deep_b_store_s4        (sched_deep_b_store_s4),
    .sched_deep_b_qty_s4          (sched_deep_b_qty_s4),
    .sched_deep_b_count_s4        (sched_deep_b_count_s4),
    .deep_sched_b_qty_s6          (deep_sched_b_qty_s6),
    .deep_sched_b_count_s6        (deep_sched_b_count_s6),
    .deep_sched_b_wrap_s6         (deep_sched_b_wrap_s6),
    .deep_sched_summary           (deep_sched_summary),
    .sched_deep_clear_valid       (sched_deep_clear_valid),
    .sched_deep_clear_side        (sched_deep_clear_side),
    .sched_deep_clear_mask        (sched_deep_clear_mask),
    .sched_deep_leaf_valid        (sched_deep_leaf_valid),
    .sched_deep_leaf_side         (sched_deep_leaf_side),
    .sched_deep_leaf_word         (sched_deep_leaf_word),
    .deep_sched_leaf_bits_r1      (deep_sched_leaf_bits_r1),
    .sched_deep_find_valid_f0     (sched_deep_find_valid_f0),
    .sched_deep_find_tag_f0       (sched_deep_find_tag_f0),
    .sched_deep_find_side_f0      (sched_deep_find_side_f0),
    .sched_deep_find_key_f0       (sched_deep_find_key_f0),
    .sched_deep_find_anchor_f0    (sched_deep_find_anchor_f0),
    .sched_deep_find_first_f0     (sched_deep_find_first_f0),
    .deep_sched_find_valid_f3     (deep_sched_find_valid_f3),
    .deep_sched_find_tag_f3       (deep_sched_find_tag_f3),
    .deep_sched_find_num_f3       (deep_sched_find_num_f3),
    .deep_sched_find_exhausted_f3 (deep_sched_find_exhausted_f3),
    .deep_sched_find_keys_f3      (deep_sched_find_keys_f3),
    .sched_deep_read_valid        (sched_deep_read_valid),
    .sched_deep_read_side         (sched_deep_read_side),
    .sched_deep_read_key          (sched_deep_read_key),
    .sched_deep_read_forward      (sched_deep_read_forward),
    .deep_sched_read_grant        (deep_sched_read_grant),
    .deep_sched_read_bank_busy    (deep_sched_read_bank_busy),
    .deep_sched_read_valid_r1     (deep_sched_read_valid_r1),
    .deep_sched_read_side_r1      (deep_sched_read_side_r1),
    .deep_sched_read_qty_r1       (deep_sched_read_qty_r1),
    .deep_sched_read_count_r1     (deep_sched_read_count_r1),
    .sched_ovf_op_valid           (sched_ovf_op_valid),
    .sched_ovf_op                 (sched_ovf_op),
    .ovf_sched_result             (ovf_sched_result),
    .ovf_sched_early_error        (ovf_sched_early_error),
    .ovf_sched_occupancy          (ovf_regs_occupancy),
    .sched_egress_valid_s6        (sched_egress_valid_s6),
    .sched_egress_done_s6         (sched_egress_done_s6),
    .sched_egress_wait_push       (sched_egress_wait_push),
    .sched_egress_wait_pop        (sched_egress_wait_pop),
    .egress_sched_replay_room     (egress_sched_replay_room),
    .sched_ingress_stale          (sched_ingress_stale),
    .sched_regs_refill            (sched_regs_refill),
    .sched_regs_ovf_high_water    (sched_regs_ovf_high_water),
    .sched_regs_slide             (sched_regs_slide),
    .sched_regs_slide_side        (sched_regs_slide_side),
    .sched_regs_ovf_lost          (sched_regs_ovf_lost),
    .sched_snap_side_busy         (sched_snap_side_busy),
    .sched_ingress_block          (sched_ingress_block),
    .snap_sched_find_valid        (snap_sched_find_valid),
    .snap_sched_find_side         (snap_sched_find_side),
    .snap_sched_find_key          (snap_sched_find_key),
    .sched_snap_find_ready        (sched_snap_find_ready),
    .sched_snap_find_valid_f3     (sched_snap_find_valid_f3),
    .sched_snap_find_num_f3       (sched_snap_find_num_f3),
    .sched_snap_find_exhausted_f3 (sched_snap_find_exhausted_f3),
    .sched_snap_find_keys_f3      (sched_snap_find_keys_f3),
    .snap_sched_read_valid        (snap_sched_read_valid),
    .snap_sched_read_side         (snap_sched_read_side),
    .snap_sched_read_key          (snap_sched_read_key),
    .sched_snap_read_ready        (sched_snap_read_ready),
    .sched_snap_read_valid_r1     (sched_snap_read_valid_r1),
    .sched_snap_read_qty_r1       (sched_snap_read_qty_r1),
    .sched_snap_read_count_r1     (sched_snap_read_count_r1),
    .snap_sched_ovf_valid         (snap_sched_ovf_valid),
    .snap_sched_ovf_side          (snap_sched_ovf_side),
    .snap_sched_ovf_key           (snap_sched_ovf_key),
    .sched_snap_ovf_ready         (sched_snap_ovf_ready),
    .sched_snap_ovf_valid         (sched_snap_ovf_valid),
    .sched_snap_ovf_result        (sched_snap_ovf_result),
    .sched_snap_anchor_valid      (sched_snap_anchor_valid),
    .sched_snap_anchor_key        (sched_snap_anchor_key)
  );

  sdw_ovf u_ovf (
    .clk                  (clk),
    .rst_n                (rst_n),
    .sched_ovf_op_valid   (sched_ovf_op_valid),
    .sched_ovf_op         (sched_ovf_op),
    .ovf_sched_result     (ovf_sched_result),
    .ovf_sched_early_error(ovf_sched_early_error),
    .ovf_regs_occupancy   (ovf_regs_occupancy),
    .ovf_regs_high_water  (ovf_regs_high_water)
  );

  sdw_deep #(
    .TagW(4)
  ) u_deep (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .sched_deep_a_valid_s4        (sched_deep_a_valid_s4),
    .sched_deep_a_clear_s4        (sched_deep_a_clear_s4),
    .sched_deep_a_side_s4         (sched_deep_a_side_s4),
    .sched_deep_a_change_s4       (sched_deep_a_change_s4),
    .sched_deep_a_store_s4        (sched_deep_a_store_s4),
    .sched_deep_a_qty_s4          (sched_deep_a_qty_s4),
    .sched_deep_a_count_s4        (sched_deep_a_count_s4),
    .deep_sched_a_qty_s5          (deep_sched_a_qty_s5),
    .deep_sched_a_count_s5        (deep_sched_a_count_s5),
    .deep_sched_a_wrap_s5         (deep_sched_a_wrap_s5),
    .sched_deep_b_valid_s4        (sched_deep_b_valid_s4),
    .sched_deep_b_side_s4         (sched_deep_b_side_s4),
    .sched_deep_b_change_s4       (sched_deep_b_change_s4),
    .sched_deep_b_store_s4        (sched_deep_b_store_s4),
    .sched_deep_b_qty_s4          (sched_deep_b_qty_s4),
    .sched_deep_b_count_s4        (sched_deep_b_count_s4),
    .deep_sched_b_qty_s6          (deep_sched_b_qty_s6),
    .deep_sched_b_count_s6        (deep_sched_b_count_s6),
    .deep_sched_b_wrap_s6         (deep_sched_b_wrap_s6),
    .deep_sched_summary           (deep_sched_summary),
    .sched_deep_clear_valid       (sched_deep_clear_valid),
    .sched_deep_clear_side        (sched_deep_clear_side),
    .sched_deep_clear_mask        (sched_deep_clear_mask),
    .sched_deep_leaf_valid        (sched_deep_leaf_valid),
    .sched_deep_leaf_side         (sched_deep_leaf_side),
    .sched_deep_leaf_word         (sched_deep_leaf_word),
    .deep_sched_leaf_bits_r1      (deep_sched_leaf_bits_r1),
    .sched_deep_find_valid_f0     (sched_deep_find_valid_f0),
    .sched_deep_find_tag_f0       (sched_deep_find_tag_f0),
    .sched_deep_find_side_f0      (sched_deep_find_side_f0),
    .sched_deep_find_key_f0       (sched_deep_find_key_f0),
    .sched_deep_find_anchor_f0    (sched_deep_find_anchor_f0),
    .sched_deep_find_first_f0     (sched_deep_find_first_f0),
    .deep_sched_find_valid_f3     (deep_sched_find_valid_f3),
    .deep_sched_find_tag_f3       (deep_sched_find_tag_f3),
    .deep_sched_find_num_f3       (deep_sched_find_num_f3),
    .deep_sched_find_exhausted_f3 (deep_sched_find_exhausted_f3),
    .deep_sched_find_keys_f3      (deep_sched_find_keys_f3),
    .sched_deep_read_valid        (sched_deep_read_valid),
    .sched_deep_read_side         (sched_deep_read_side),
    .sched_deep_read_key          (sched_deep_read_key),
    .sched_deep_read_forward      (sched_deep_read_forward),
    .deep_sched_read_grant        (deep_sched_read_grant),
    .deep_sched_read_bank_busy    (deep_sched_read_bank_busy),
    .deep_sched_read_valid_r1     (deep_sched_read_valid_r1),
    .deep_sched_read_side_r1      (deep_sched_read_side_r1),
    .deep_sched_read_qty_r1       (deep_sched_read_qty_r1),
    .deep_sched_read_count_r1     (deep_sched_read_count_r1)
  );

  sdw_ladder u_ladder (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .sched_ladder_sel_valid_s2 (sched_ladder_sel_valid_s2),
    .sched_ladder_sel_book_s2  (sched_ladder_sel_book_s2),
    .sched_ladder_op_valid_s3  (sched_ladder_op_valid_s3),
    .sched_ladder_op_s3        (sched_ladder_op_s3),
    .sched_ladder_commit_s3    (sched_ladder_commit_s3),
    .ladder_sched_result_s4    (ladder_sched_result_s4),
    .ladder_sched_status       (ladder_sched_status)
  );

  // ---------------------------------------------------------------------------
  // Egress
  // ---------------------------------------------------------------------------
  sdw_egress u_egress (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .sched_egress_valid_s6        (sched_egress_valid_s6),
    .sched_egress_done_s6         (sched_egress_done_s6),
    .ingress_egress_start         (ingress_egress_start),
    .ingress_egress_book          (ingress_ordtab_event_s0.book),
    .egress_ingress_room          (egress_ingress_room),
    .sched_egress_wait_push       (sched_egress_wait_push),
    .sched_egress_wait_pop        (sched_egress_wait_pop),
    .egress_sched_replay_room     (egress_sched_replay_room),
    .m_axis_tvalid                (m_axis_tvalid),
    .m_axis_tready                (m_axis_tready),
    .m_axis_tdata                 (m_axis_tdata),
    .m_axis_tlast                 (m_axis_tlast),
    .egress_regs_report           (egress_regs_report),
    .regs_egress_snap_start       (regs_egress_snap_start),
    .regs_egress_snap_book        (regs_egress_snap_book),
    .egress_regs_snap_busy        (egress_regs_snap_busy),
    .egress_regs_snap_done        (egress_regs_snap_done),
    .sched_snap_side_busy         (sched_snap_side_busy),
    .sched_snap_anchor_valid      (sched_snap_anchor_valid),
    .sched_snap_anchor_key        (sched_snap_anchor_key),
    .snap_sched_find_valid        (snap_sched_find_valid),
    .snap_sched_find_side         (snap_sched_find_side),
    .snap_sched_find_key          (snap_sched_find_key),
    .sched_snap_find_ready        (sched_snap_find_ready),
    .sched_snap_find_valid_f3     (sched_snap_find_valid_f3),
    .sched_snap_find_num_f3       (sched_snap_find_num_f3),
    .sched_snap_find_exhausted_f3 (sched_snap_find_exhausted_f3),
    .sched_snap_find_keys_f3      (sched_snap_find_keys_f3),
    .snap_sched_read_valid        (snap_sched_read_valid),
    .snap_sched_read_side         (snap_sched_read_side),
    .snap_sched_read_key          (snap_sched_read_key),
    .sched_snap_read_ready        (sched_snap_read_ready),
    .sched_snap_read_valid_r1     (sched_snap_read_valid_r1),
    .sched_snap_read_qty_r1       (sched_snap_read_qty_r1),
    .sched_snap_read_count_r1     (sched_snap_read_count_r1),
    .snap_sched_ovf_valid         (snap_sched_ovf_valid),
    .snap_sched_ovf_side          (snap_sched_ovf_side),
    .snap_sched_ovf_key           (snap_sched_ovf_key),
    .sched_snap_ovf_ready         (sched_snap_ovf_ready),
    .sched_snap_ovf_valid         (sched_snap_ovf_valid),
    .sched_snap_ovf_result        (sched_snap_ovf_result)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  sdw_regs u_regs (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .psel                     (psel),
    .penable                  (penable),
    .pwrite                   (pwrite),
    .paddr                    (paddr),
    .pwdata                   (pwdata),
    .pstrb                    (pstrb),
    .pprot                    (pprot),
    .pready                   (pready),
    .prdata                   (prdata),
    .pslverr                  (pslverr),
    .irq                      (irq),
    .ordtab_ingress_init_done (ordtab_ingress_init_done),
    .ingress_regs_stale       (ingress_regs_stale),
    .ingress_epochs           (ingress_epochs),
    .ingress_regs_accept      (ingress_regs_accept),
    .egress_regs_report       (egress_regs_report),
    .sched_regs_refill        (sched_regs_refill),
    .ordtab_regs_stash_count  (ordtab_regs_stash_count),
    .ordtab_regs_stash_high   (ordtab_regs_stash_high),
    .ordtab_regs_scrub_passes (ordtab_regs_scrub_passes),
    .ingress_regs_clear_wait  (ingress_regs_clear_wait),
    .sched_regs_slide         (sched_regs_slide),
    .sched_regs_ovf_lost      (sched_regs_ovf_lost),
    .ovf_regs_occupancy       (ovf_regs_occupancy),
    .ovf_regs_high_water      (sched_regs_ovf_high_water),
    .regs_egress_snap_start   (regs_egress_snap_start),
    .regs_egress_snap_book    (regs_egress_snap_book),
    .egress_regs_snap_busy    (egress_regs_snap_busy),
    .egress_regs_snap_done    (egress_regs_snap_done)
  );

endmodule
