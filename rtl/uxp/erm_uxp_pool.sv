// Unexpected pool. Entries are keyed by (comm, gen, seq, step, chunk) in a
// 64-entry flop CAM, and their payload lives in 1 KiB blocks of two one-port
// line banks, linked in arrival order and taken one at a time while the packet
// streams in. Admission reserves the whole payload against the free blocks and
// the communicator's quota, and a freed entry returns its blocks once its fill is closed.
// After a commit, entries of generations the commit retired are checked against
// every live context key, one key a cycle, and those no context claims are freed
// and counted as stale drops. Entries that arrive later for a retired generation
// are reported back by the communicator table and checked the same way.
module erm_uxp_pool
  import erm_pkg::*;
#(
    localparam int unsigned POOL_ID_W = $clog2(POOL_BLOCKS),
    localparam int unsigned POOL_COUNT_W = $clog2(POOL_BLOCKS + 1),
    localparam int unsigned ENTRY_BLOCKS_W = 5
) (
    input logic clk,
    input logic rst_n,

    // lookup in stage 0 of the header's key or the post's, results in stage 1
    input  logic                          lookup_valid,
    input  logic                          lookup_post,
    input  comm_id_t                      header_comm,
    input  gen_t                          header_gen,
    input  seq_t                          header_seq,
    input  step_t                         header_step,
    input  chunk_t                        header_chunk,
    input  comm_id_t                      post_comm,
    input  gen_t                          post_gen,
    input  seq_t                          post_seq,
    input  step_t                         post_step,
    input  chunk_t                        post_chunk,
    output logic                          hit_m1,
    output logic       [   POOL_ID_W-1:0] hit_id_m1,
    output dtype_e                        hit_dtype_m1,
    output redop_e                        hit_op_m1,
    output logic                          hit_narrow_m1,
    output pkt_bytes_t                    hit_bytes_m1,
    output logic       [POOL_COUNT_W-1:0] comm_blocks_m1,
    output logic       [POOL_COUNT_W-1:0] free_blocks,
    output logic                          entry_free,

    // admission in stage 1
    input logic                            admit_valid,
    input comm_id_t                        admit_comm,
    input gen_t                            admit_gen,
    input seq_t                            admit_seq,
    input step_t                           admit_step,
    input chunk_t                          admit_chunk,
    input dtype_e                          admit_dtype,
    input redop_e                          admit_op,
    input logic                            admit_narrow,
    input pkt_bytes_t                      admit_bytes,
    input logic       [ENTRY_BLOCKS_W-1:0] admit_blocks,
    input logic                            admit_payload,

    output logic [POOL_ID_W-1:0] admit_id,

    // claim by a post in stage 1
    input logic                 claim_valid,
    input logic [POOL_ID_W-1:0] claim_id,
    input logic                 claim_release,

    // payload written by the steering
    input logic  write_valid,
    input logic  write_last,
    input logic  write_broken,
    input line_t write_data,

    // replay reads
    input  logic                      read_valid,
    input  logic  [    POOL_ID_W-1:0] read_id,
    input  logic  [CHUNK_LINES_W-1:0] read_line,
    output logic                      read_ready,
    output line_t                     read_data,
    output logic                      read_broken,
    input  logic                      replay_done_valid,
    input  logic  [    POOL_ID_W-1:0] replay_done_id,
    input  logic                      replay_skip_valid,
    input  logic  [    POOL_ID_W-1:0] replay_skip_id,

    // frees by destroy, kill and commit
    input  logic                     destroy_valid,
    input  comm_id_t                 destroy_comm,
    input  logic                     kill_valid,
    input  logic                     kill_seen,
    input  ctx_id_t                  kill_ctx,
    input  erm_ctx_key_t [N_CTX-1:0] ctx_keys,
    output logic         [N_CTX-1:0] ctx_pool_busy,
    input  logic                     commit_valid,
    input  comm_id_t                 commit_comm,
    input  gen_t                     commit_gen,
    input  logic                     retired_valid,
    input  comm_id_t                 retired_comm,
    input  gen_t                     retired_gen,
    input  logic                     retired_gone,
    output logic                     stale_valid,
    output comm_id_t                 stale_comm,
    input  logic                     stale_ready,

    // generation users
    output logic     comm_user_valid,
    output logic     comm_user_inc,
    output comm_id_t comm_user_comm,
    output gen_t     comm_user_gen,

    output logic init_done
);

  localparam int unsigned N_ENTRIES = POOL_BLOCKS;
  localparam int unsigned BLOCK_W = $clog2(POOL_BLOCKS);
  localparam int unsigned BLOCK_LINES = POOL_LINES / POOL_BLOCKS;
  localparam int unsigned OFFSET_W = $clog2(BLOCK_LINES);
  localparam int unsigned BANK_LINES = POOL_LINES / 2;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_LINES);
  localparam int unsigned KILL_CNT_W = $clog2(N_ENTRIES + 1);
  localparam int unsigned POOL_LINES_W = $clog2(POOL_LINES);
  localparam int unsigned STALE_DEPTH = 4;

  typedef logic [POOL_ID_W-1:0] entry_id_t;
  typedef logic [BLOCK_W-1:0] block_t;

  typedef struct packed {
    comm_id_t comm;
    gen_t     gen;
    seq_t     seq;
    step_t    step;
    chunk_t   chunk;
  } pool_key_t;

  typedef struct packed {
    dtype_e                    dtype;
    logic                      narrow;
    redop_e                    op;
    pkt_bytes_t                bytes;
    logic [ENTRY_BLOCKS_W-1:0] blocks;
    block_t                    first;
  } pool_info_t;

  // entries
  pool_key_t key_q[N_ENTRIES];
  pool_info_t info_q[N_ENTRIES];
  logic [N_ENTRIES-1:0] valid_q;
  logic [N_ENTRIES-1:0] filling_q;
  logic [N_ENTRIES-1:0] replaying_q;
  logic [N_ENTRIES-1:0] done_q;
  logic [N_ENTRIES-1:0] doomed_q;
  logic [N_ENTRIES-1:0] broken_q;
  logic [N_ENTRIES-1:0] kill_tagged_q;
  ctx_id_t kill_tag_q[N_ENTRIES];
  logic [N_ENTRIES-1:0] free_pending;
  logic [POOL_COUNT_W-1:0] free_avail_q;

  // blocks
  logic [POOL_BLOCKS-1:0] block_free_q;
  entry_id_t block_owner_q[POOL_BLOCKS];
  block_t block_next_q[POOL_BLOCKS];

  // lookup
  pool_key_t header_key;
  pool_key_t post_key;
  pool_key_t admit_key;
  logic [N_ENTRIES-1:0] header_match;
  logic [N_ENTRIES-1:0] post_match;
  logic admit_header;
  logic admit_post;
  logic [N_ENTRIES-1:0] key_match;
  logic [N_ENTRIES-1:0] comm_match;
  logic [N_ENTRIES-1:0] key_match_m1;
  logic [N_ENTRIES-1:0] comm_match_m1;
  pool_info_t hit_info_m1;
  logic [N_ENTRIES-1:0] admit_hot;

  // filling
  logic fill_active_q;
  entry_id_t fill_id_q;
  logic [CHUNK_LINES_W-1:0] fill_line_q;
  block_t fill_block_q;
  block_t alloc_block;
  block_t write_block;
  logic [POOL_LINES_W-1:0] write_addr;

  // replay
  block_t read_block_q;
  block_t read_block;
  logic [POOL_LINES_W-1:0] read_addr;
  logic read_written;
  logic read_bank_q;

  // banks
  logic [1:0] bank_en;
  logic [1:0] bank_we;
  logic [BANK_ADDR_W-1:0] bank_addr[2];
  line_t bank_rdata[2];

  // frees
  logic free_valid;
  entry_id_t free_id;
  logic [N_ENTRIES-1:0] free_hot;
  logic [N_ENTRIES-1:0] destroy_match;
  logic [N_ENTRIES-1:0] kill_match;
  logic [N_ENTRIES-1:0] kill_match_q;
  logic kill_count_valid_q;
  ctx_id_t kill_count_ctx_q;
  logic [KILL_CNT_W-1:0] kill_left_q[N_CTX];
  logic [KILL_CNT_W-1:0] kill_count;
  logic kill_freed_q;
  ctx_id_t kill_freed_ctx_q;

  // context key compare, shared by the kill and the stale scan
  erm_ctx_key_t check_key;
  logic check_valid;
  logic [N_ENTRIES-1:0] check_hit;
  logic admit_check_hit;
  logic unused_check_inc;
  logic [N_ENTRIES-1:0] replay_end_hot;

  // stale scan after a commit
  logic [N_ENTRIES-1:0] commit_match;
  logic [N_ENTRIES-1:0] retired_match;
  logic [N_ENTRIES-1:0] gone_match;
  logic retired_now;
  logic admit_retired;
  logic [N_ENTRIES-1:0] candidate_q;
  ctx_id_t candidate_start_q[N_ENTRIES];
  logic [N_ENTRIES-1:0] candidate_add;
  logic [N_ENTRIES-1:0] candidate_kept;
  logic [N_ENTRIES-1:0] candidate_stale;
  logic scan_step;
  ctx_id_t scan_ptr_q;
  ctx_id_t scan_ptr_next;
  logic [N_ENTRIES-1:0] stale_tag_q;
  logic stale_push;
  logic stale_room;
  // the count queue's room is all the free path needs
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(STALE_DEPTH+1)-1:0] stale_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  // Lowest set bit, by a tree of pairs that is six levels deep for 64 bits, and 0 for none. A
  // loop over the bits would give a chain of 64 cells.
  function automatic entry_id_t lowest_set(logic [N_ENTRIES-1:0] bits);
    logic [N_ENTRIES-1:0] any;
    entry_id_t id[N_ENTRIES];
    any = bits;
    for (int unsigned n = 0; n < N_ENTRIES; n++) begin
      id[n] = '0;
    end
    for (int unsigned level = 0; level < POOL_ID_W; level++) begin
      for (int unsigned n = 0; n < (N_ENTRIES >> (level + 1)); n++) begin
        if (!any[2*n] && any[2*n+1]) begin
          id[n] = id[2*n+1] | (entry_id_t'(1) << level);
        end else begin
          id[n] = id[2*n];
        end
        any[n] = any[2*n] || any[2*n+1];
      end
    end
    return id[0];
  endfunction

  // A commit to generation g keeps g and the generations ahead of it.
  function automatic logic retired(gen_t new_gen, gen_t gen);
    return (gen != new_gen) && !gen_ahead(new_gen, gen);
  endfunction

  // Lookup in stage 0, with an admission in stage 1 forwarded. Both keys are compared and the
  // operation picks a result, so the choice of operation runs beside the compare, not ahead of
  // it. Only arrivals use the blocks of their communicator, so that compare takes the header.
  assign header_key = '{header_comm, header_gen, header_seq, header_step, header_chunk};
  assign post_key = '{post_comm, post_gen, post_seq, post_step, post_chunk};
  assign admit_key = '{admit_comm, admit_gen, admit_seq, admit_step, admit_chunk};
  assign admit_hot = admit_valid ? (N_ENTRIES'(1) << admit_id) : '0;
  assign admit_header = (admit_key == header_key);
  assign admit_post = (admit_key == post_key);

  always_comb begin
    for (int unsigned e = 0; e < N_ENTRIES; e++) begin
      header_match[e] = valid_q[e] && !doomed_q[e] && (key_q[e] == header_key);
      post_match[e]   = valid_q[e] && !doomed_q[e] && (key_q[e] == post_key);
      comm_match[e]   = valid_q[e] && (key_q[e].comm == header_comm);
    end
    key_match = lookup_post ? post_match : header_match;
    if (admit_valid && (lookup_post ? admit_post : admit_header)) begin
      key_match = key_match | admit_hot;
    end
    if (admit_valid && admit_comm == header_comm) begin
      comm_match = comm_match | admit_hot;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid) begin
      key_match_m1  <= key_match;
      comm_match_m1 <= comm_match;
    end
  end

  // stage 1 results
  // The keys of live entries are unique, so the match register holds one entry at most, and the
  // hit is read as an OR of the matching entries.
  always_comb begin
    hit_id_m1   = '0;
    hit_info_m1 = '0;
    for (int unsigned e = 0; e < N_ENTRIES; e++) begin
      if (key_match_m1[e]) begin
        hit_id_m1   = hit_id_m1 | entry_id_t'(e);
        hit_info_m1 = pool_info_t'(hit_info_m1 | info_q[e]);
      end
    end
  end

  assign hit_m1 = ((key_match_m1 & valid_q & ~doomed_q) != '0);
  assign hit_dtype_m1 = hit_info_m1.dtype;
  assign hit_op_m1 = hit_info_m1.op;
  assign hit_narrow_m1 = hit_info_m1.narrow;
  assign hit_bytes_m1 = hit_info_m1.bytes;

  always_comb begin
    comm_blocks_m1 = '0;
    for (int unsigned e = 0; e < N_ENTRIES; e++) begin
      if (comm_match_m1[e] && valid_q[e]) begin
        comm_blocks_m1 = comm_blocks_m1 + POOL_COUNT_W'(info_q[e].blocks);
      end
    end
  end

  assign free_blocks = free_avail_q;

  assign admit_id = lowest_set(~valid_q);

  assign entry_free = (valid_q != '1);

  // block allocation for the entry being filled
  assign alloc_block = block_t'(lowest_set(block_free_q));

  assign write_block = (fill_line_q[OFFSET_W-1:0] == '0) ? alloc_block : fill_block_q;
  assign write_addr = {write_block, fill_line_q[OFFSET_W-1:0]};

  // replay follows the block chain and waits for lines still to be written
  assign read_block = (read_line == '0) ? info_q[read_id].first :
      (read_line[OFFSET_W-1:0] == '0) ? block_next_q[read_block_q] : read_block_q;
  assign read_addr = {read_block, read_line[OFFSET_W-1:0]};
  assign read_written = !(filling_q[read_id] && fill_active_q && fill_id_q == read_id &&
                          read_line >= fill_line_q);
  assign read_broken = broken_q[read_id];

  // The received write wins a bank, so a replay read waits a cycle when both want it.
  assign read_ready = read_written && !broken_q[read_id] &&
      !(write_valid && write_addr[0] == read_addr[0]);

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      bank_en[b]   = 1'b0;
      bank_we[b]   = 1'b0;
      bank_addr[b] = read_addr[POOL_LINES_W-1:1];
      if (write_valid && write_addr[0] == b[0]) begin
        bank_en[b]   = 1'b1;
        bank_we[b]   = 1'b1;
        bank_addr[b] = write_addr[POOL_LINES_W-1:1];
      end else if (read_valid && read_ready && read_addr[0] == b[0]) begin
        bank_en[b] = 1'b1;
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    erm_ram_1p #(
        .WIDTH(DATA_W),
        .DEPTH(BANK_LINES)
    ) u_bank (
        .clk      (clk),
        .req_en   (bank_en[b]),
        .req_we   (bank_we[b]),
        .req_addr (bank_addr[b]),
        .req_wdata(write_data),
        .rsp_rdata(bank_rdata[b])
    );
  end

  always_ff @(posedge clk) begin
    if (read_valid && read_ready) begin
      read_bank_q  <= read_addr[0];
      read_block_q <= read_block;
    end
  end

  assign read_data = bank_rdata[read_bank_q];

  // frees: one entry a cycle, none while an admission counts a user up, and a stale entry only
  // when its count has room
  // An entry still being filled keeps its slot until the last line, even when a claim has already
  // released it. The fill takes a block per 1 KiB as it goes, and those blocks are returned only
  // with their owner.
  assign free_pending = valid_q & ~filling_q & (done_q | (doomed_q & ~replaying_q));

  assign free_id = lowest_set(free_pending);

  assign free_valid = (free_pending != '0) && !admit_valid && (stale_room || !stale_tag_q[free_id]);
  assign free_hot = free_valid ? (N_ENTRIES'(1) << free_id) : '0;

  // The kill takes the comparators in its cycle and the scan waits. A kill uses the sequencer's
  // key of the context, which is there from admission, so entries of a context that never
  // posted are freed too. An entry admitted in the same cycle is compared as well. The scan
  // skips aborting contexts, which claim nothing more. The key is chosen by the kill's flop
  // alone, ahead of the lookup that tells a repeated kill, so the scan also waits out a repeated
  // kill, which frees nothing.
  assign check_key = kill_seen ? ctx_keys[kill_ctx] : ctx_keys[scan_ptr_q];

  // a replay ends when its last line is out, or when its job is skipped before it starts
  assign replay_end_hot = (replay_done_valid ? (N_ENTRIES'(1) << replay_done_id) : '0) |
      (replay_skip_valid ? (N_ENTRIES'(1) << replay_skip_id) : '0);
  // Pool entries hold the key of an arrival, which carries no tag.
  assign unused_check_inc = ^check_key.inc;
  assign check_valid = check_key.valid && (kill_seen || (scan_step && !check_key.aborting));
  assign admit_check_hit = admit_valid && check_valid && (admit_comm == check_key.comm) &&
      (admit_gen == check_key.gen) && (admit_seq == check_key.seq);

  always_comb begin
    for (int unsigned e = 0; e < N_ENTRIES; e++) begin
      check_hit[e] = check_valid && valid_q[e] && (key_q[e].comm == check_key.comm) &&
          (key_q[e].gen == check_key.gen) && (key_q[e].seq == check_key.seq);
    end
    check_hit = check_hit | (admit_check_hit ? admit_hot : '0);
  end

  always_comb begin
    for (int unsigned e = 0; e < N_ENTRIES; e++) begin
      destroy_match[e] = destroy_valid && (key_q[e].comm == destroy_comm) && valid_q[e];
    end
    if (destroy_valid && admit_valid && admit_comm == destroy_comm) begin
      destroy_match = destroy_match | admit_hot;
    end
    kill_match = kill_valid ? (check_hit & ~free_hot) : '0;
  end

  // Candidates: entries of the committed communicator whose generation the commit retired, an
  // admission of such a generation in the commit cycle, and entries that the communicator
  // table reports as users of a retired generation. Those come later, from packets that the
  // receive parser classified before the commit, or that belong to a live context. Each
  // candidate meets every context key once, from the scan position after it was added, and is
  // kept if one of them matches. An entry reported for a communicator that is no longer valid
  // is freed at once without a count, as the destroy would have done.
  always_comb begin
    for (int unsigned e = 0; e < N_ENTRIES; e++) begin
      commit_match[e] = commit_valid && valid_q[e] && !doomed_q[e] &&
          (key_q[e].comm == commit_comm) && retired(commit_gen, key_q[e].gen);
      retired_match[e] = retired_valid && !retired_gone && valid_q[e] && !doomed_q[e] &&
          (key_q[e].comm == retired_comm) && (key_q[e].gen == retired_gen);
      gone_match[e] = retired_valid && retired_gone && valid_q[e] &&
          (key_q[e].comm == retired_comm) && (key_q[e].gen == retired_gen);
    end
  end

  assign retired_now = commit_valid && (admit_comm == commit_comm) && retired(
      commit_gen, admit_gen
  );
  assign admit_retired = admit_valid && retired_now;
  assign candidate_add = commit_match | retired_match | (admit_retired ? admit_hot : '0);

  assign scan_step = (candidate_q != '0) && !kill_seen;
  assign scan_ptr_next = scan_ptr_q + ctx_id_t'(scan_step);
  assign candidate_kept = scan_step ? (candidate_q & check_hit) : '0;

  always_comb begin
    for (int unsigned e = 0; e < N_ENTRIES; e++) begin
      candidate_stale[e] = scan_step && candidate_q[e] && !check_hit[e] && !doomed_q[e] &&
          (candidate_start_q[e] == scan_ptr_q + 1'b1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_q <= '0;
      scan_ptr_q  <= '0;
      stale_tag_q <= '0;
    end else begin
      candidate_q <= ((candidate_q & ~candidate_kept & ~candidate_stale & ~doomed_q) |
                      candidate_add) & ~free_hot & ~destroy_match & ~gone_match & ~kill_match &
          ~((claim_valid) ? (N_ENTRIES'(1) << claim_id) : '0);
      scan_ptr_q <= scan_ptr_next;
      stale_tag_q <= (stale_tag_q & ~admit_hot & ~free_hot) | candidate_stale;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < N_ENTRIES; e++) begin
      if (candidate_add[e]) begin
        candidate_start_q[e] <= scan_ptr_next;
      end
    end
  end

  // stale drop counts, one per freed stale entry
  assign stale_push = free_valid && stale_tag_q[free_id];

  erm_fifo #(
      .data_t(comm_id_t),
      .DEPTH (STALE_DEPTH)
  ) u_stale (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(stale_push),
      .push_ready(stale_room),
      .push_data (key_q[free_id].comm),
      .pop_valid (stale_valid),
      .pop_ready (stale_ready),
      .pop_data  (stale_comm),
      .fill_count(stale_fill)
  );

  assign comm_user_valid = admit_valid || free_valid;
  assign comm_user_inc   = admit_valid;
  assign comm_user_comm  = admit_valid ? admit_comm : key_q[free_id].comm;
  assign comm_user_gen   = admit_valid ? admit_gen : key_q[free_id].gen;

  // entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      filling_q <= '0;
      replaying_q <= '0;
      done_q <= '0;
      doomed_q <= '0;
      broken_q <= '0;
      kill_tagged_q <= '0;
      free_avail_q <= POOL_COUNT_W'(POOL_BLOCKS);
    end else begin
      valid_q <= (valid_q | admit_hot) & ~free_hot;
      filling_q <= (filling_q | (admit_payload ? admit_hot : '0)) &
          ~((write_valid && write_last) ? (N_ENTRIES'(1) << fill_id_q) : '0);
      replaying_q <= (replaying_q | ((claim_valid && !claim_release) ? (N_ENTRIES'(1) << claim_id) : '0)) &
          ~replay_end_hot;
      done_q <= (done_q | ((claim_valid && claim_release) ? (N_ENTRIES'(1) << claim_id) : '0) |
                 replay_end_hot) & ~admit_hot &
          ~free_hot;
      doomed_q <= ((doomed_q & ~admit_hot) | destroy_match | gone_match | kill_match |
                   candidate_stale |
                   ((write_valid && write_broken) ? (N_ENTRIES'(1) << fill_id_q) : '0)) &
          ~free_hot;
      broken_q <= (broken_q | ((write_valid && write_broken) ? (N_ENTRIES'(1) << fill_id_q) : '0)) &
          ~admit_hot;
      kill_tagged_q <= ((kill_tagged_q & ~admit_hot) | kill_match) & ~free_hot;
      free_avail_q <= free_avail_q - (admit_valid ? POOL_COUNT_W'(admit_blocks) : '0) +
          (free_valid ? POOL_COUNT_W'(info_q[free_id].blocks) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (admit_valid) begin
      key_q[admit_id] <= admit_key;
      info_q[admit_id].dtype <= admit_dtype;
      info_q[admit_id].op <= admit_op;
      info_q[admit_id].narrow <= admit_narrow;
      info_q[admit_id].bytes <= admit_bytes;
      info_q[admit_id].blocks <= admit_blocks;
    end
    if (write_valid && fill_line_q == '0) begin
      info_q[fill_id_q].first <= alloc_block;
    end
    for (int unsigned e = 0; e < N_ENTRIES; e++) begin
      if (kill_match[e]) begin
        kill_tag_q[e] <= kill_ctx;
      end
    end
  end

  // filling
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_active_q <= 1'b0;
      fill_id_q <= '0;
      fill_line_q <= '0;
      fill_block_q <= '0;
      block_free_q <= '1;
    end else begin
      if (admit_valid && admit_payload) begin
        fill_active_q <= 1'b1;
        fill_id_q <= admit_id;
        fill_line_q <= '0;
      end else if (write_valid) begin
        fill_line_q  <= fill_line_q + 1'b1;
        fill_block_q <= write_block;
        if (write_last) begin
          fill_active_q <= 1'b0;
        end
      end
      for (int unsigned b = 0; b < POOL_BLOCKS; b++) begin
        if (write_valid && fill_line_q[OFFSET_W-1:0] == '0 && alloc_block == block_t'(b)) begin
          block_free_q[b] <= 1'b0;
        end else if (free_valid && !block_free_q[b] && block_owner_q[b] == free_id) begin
          block_free_q[b] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid && fill_line_q[OFFSET_W-1:0] == '0) begin
      block_owner_q[alloc_block] <= fill_id_q;
      if (fill_line_q != '0) begin
        block_next_q[fill_block_q] <= alloc_block;
      end
    end
  end

  // kills wait for the entries that matched their key
  always_comb begin
    kill_count = '0;
    for (int unsigned e = 0; e < N_ENTRIES; e++) begin
      kill_count = kill_count + KILL_CNT_W'(kill_match_q[e]);
    end
  end

  // A killed entry's free is taken off its context's count a cycle later, from flops, because
  // the free is decided late in the cycle. The count is above zero until then, so the context
  // stays busy for that cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_match_q <= '0;
      kill_count_valid_q <= 1'b0;
      kill_count_ctx_q <= '0;
      kill_freed_q <= 1'b0;
      kill_freed_ctx_q <= '0;
      for (int unsigned c = 0; c < N_CTX; c++) begin
        kill_left_q[c] <= '0;
      end
    end else begin
      kill_match_q <= kill_match & ~kill_tagged_q;
      kill_count_valid_q <= kill_valid;
      kill_count_ctx_q <= kill_ctx;
      kill_freed_q <= free_valid && kill_tagged_q[free_id];
      kill_freed_ctx_q <= kill_tag_q[free_id];
      for (int unsigned c = 0; c < N_CTX; c++) begin
        kill_left_q[c] <= kill_left_q[c] +
            ((kill_count_valid_q && kill_count_ctx_q == ctx_id_t'(c)) ? kill_count : '0) -
            KILL_CNT_W'(kill_freed_q && kill_freed_ctx_q == ctx_id_t'(c));
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < N_CTX; c++) begin
      ctx_pool_busy[c] = (kill_left_q[c] != '0) ||
          (kill_count_valid_q && kill_count_ctx_q == ctx_id_t'(c));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= 1'b1;
    end
  end

endmodule
