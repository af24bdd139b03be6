// Proof harness for the unexpected pool: block ownership and reservations
module erm_uxp_pool_prop
  import erm_pkg::*;
#(
    localparam int unsigned POOL_ID_W = $clog2(POOL_BLOCKS),
    localparam int unsigned POOL_COUNT_W = $clog2(POOL_BLOCKS + 1),
    localparam int unsigned ENTRY_BLOCKS_W = 5,
    localparam int unsigned BLOCK_LINES = POOL_LINES / POOL_BLOCKS
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               lookup_valid,
    input comm_id_t                           lookup_comm,
    input logic     [               1:0]      lookup_gen,
    input logic     [               1:0]      lookup_seq,
    input logic     [               1:0]      lookup_chunk,
    input logic                               admit_valid,
    input comm_id_t                           admit_comm,
    input logic     [               1:0]      admit_gen,
    input logic     [               1:0]      admit_seq,
    input logic     [               1:0]      admit_chunk,
    input logic                               admit_empty,
    input logic     [ENTRY_BLOCKS_W-1:0]      admit_blocks,
    input logic     [ CHUNK_LINES_W-1:0]      admit_lines,
    input logic                               claim_valid,
    input logic                               claim_release,
    input logic                               write_valid,
    input logic                               write_broken,
    input logic                               read_valid,
    input logic     [     POOL_ID_W-1:0]      read_id,
    input logic     [ CHUNK_LINES_W-1:0]      read_line,
    input logic                               replay_done_valid,
    input logic     [     POOL_ID_W-1:0]      replay_done_id,
    input logic                               destroy_valid,
    input comm_id_t                           destroy_comm,
    input logic                               kill_valid,
    input ctx_id_t                            kill_ctx,
    input logic     [         N_CTX-1:0]      key_valid,
    input logic     [         N_CTX-1:0]      key_aborting,
    input comm_id_t [         N_CTX-1:0]      key_comm,
    input logic     [         N_CTX-1:0][1:0] key_gen,
    input logic     [         N_CTX-1:0][1:0] key_seq,
    input logic                               commit_valid,
    input comm_id_t                           commit_comm,
    input logic     [               1:0]      commit_gen,
    input logic                               retired_valid,
    input comm_id_t                           retired_comm,
    input logic     [               1:0]      retired_gen,
    input logic                               retired_gone,
    input logic                               stale_ready
);

  typedef logic [POOL_ID_W-1:0] entry_id_t;
  typedef logic [POOL_COUNT_W-1:0] count_t;

  // only ownership is checked here
  // verilator lint_off UNUSEDSIGNAL
  logic                     hit_m1;
  entry_id_t                hit_id_m1;
  dtype_e                   hit_dtype_m1;
  redop_e                   hit_op_m1;
  pkt_bytes_t               hit_bytes_m1;
  count_t                   comm_blocks_m1;
  count_t                   free_blocks;
  logic                     entry_free;
  entry_id_t                admit_id;
  logic                     read_ready;
  line_t                    read_data;
  logic                     read_broken;
  logic         [N_CTX-1:0] ctx_pool_busy;
  logic                     stale_valid;
  comm_id_t                 stale_comm;
  logic                     comm_user_valid;
  logic                     comm_user_inc;
  comm_id_t                 comm_user_comm;
  gen_t                     comm_user_gen;
  logic                     init_done;
  // verilator lint_on UNUSEDSIGNAL

  logic                     admit_payload;
  erm_ctx_key_t [N_CTX-1:0] ctx_keys;

  // keys and headers take few values, so that they often collide
  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      ctx_keys[c] = '{
          valid: key_valid[c],
          aborting: key_aborting[c],
          inc: '0,
          comm: key_comm[c],
          gen: gen_t'(key_gen[c]),
          seq: seq_t'(key_seq[c])
      };
    end
  end
  logic      write_last;
  entry_id_t claim_id;

  erm_uxp_pool u_pool (
      .clk              (clk),
      .rst_n            (rst_n),
      .lookup_valid     (lookup_valid),
      .lookup_post      (1'b0),
      .header_comm      (lookup_comm),
      .header_gen       (gen_t'(lookup_gen)),
      .header_seq       (seq_t'(lookup_seq)),
      .header_step      ('0),
      .header_chunk     (chunk_t'(lookup_chunk)),
      .post_comm        ('0),
      .post_gen         ('0),
      .post_seq         ('0),
      .post_step        ('0),
      .post_chunk       ('0),
      .hit_m1           (hit_m1),
      .hit_id_m1        (hit_id_m1),
      .hit_dtype_m1     (hit_dtype_m1),
      .hit_op_m1        (hit_op_m1),
      .hit_bytes_m1     (hit_bytes_m1),
      .comm_blocks_m1   (comm_blocks_m1),
      .free_blocks      (free_blocks),
      .entry_free       (entry_free),
      .admit_valid      (admit_valid),
      .admit_comm       (admit_comm),
      .admit_gen        (gen_t'(admit_gen)),
      .admit_seq        (seq_t'(admit_seq)),
      .admit_step       ('0),
      .admit_chunk      (chunk_t'(admit_chunk)),
      .admit_dtype      (DT_FP32),
      .admit_op         (OP_SUM),
      .admit_bytes      (pkt_bytes_t'(!admit_empty)),
      .admit_blocks     (admit_blocks),
      .admit_payload    (admit_payload),
      .admit_id         (admit_id),
      .claim_valid      (claim_valid),
      .claim_id         (claim_id),
      .claim_release    (claim_release),
      .write_valid      (write_valid),
      .write_last       (write_last),
      .write_broken     (write_broken),
      .write_data       ('0),
      .read_valid       (read_valid),
      .read_id          (read_id),
      .read_line        (read_line),
      .read_ready       (read_ready),
      .read_data        (read_data),
      .read_broken      (read_broken),
      .replay_done_valid(replay_done_valid),
      .replay_done_id   (replay_done_id),
      .replay_skip_valid(1'b0),
      .replay_skip_id   ('0),
      .destroy_valid    (destroy_valid),
      .destroy_comm     (destroy_comm),
      .kill_valid       (kill_valid),
      .kill_seen        (kill_valid),
      .kill_ctx         (kill_ctx),
      .ctx_keys         (ctx_keys),
      .ctx_pool_busy    (ctx_pool_busy),
      .commit_valid     (commit_valid),
      .commit_comm      (commit_comm),
      .commit_gen       (gen_t'(commit_gen)),
      .retired_valid    (retired_valid),
      .retired_comm     (retired_comm),
      .retired_gen      (gen_t'(retired_gen)),
      .retired_gone     (retired_gone),
      .stale_valid      (stale_valid),
      .stale_comm       (stale_comm),
      .stale_ready      (stale_ready),
      .comm_user_valid  (comm_user_valid),
      .comm_user_inc    (comm_user_inc),
      .comm_user_comm   (comm_user_comm),
      .comm_user_gen    (comm_user_gen),
      .init_done        (init_done)
  );

  // The proof starts from this flag's initial value, and disable iff samples
  // the asynchronous reset of the design.
  // verilator lint_off PROCASSINIT
  // verilator lint_off SYNCASYNCNET

  // reset in the first cycle, free afterwards
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n);

  logic lookup_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
    end else begin
      lookup_valid_q <= lookup_valid;
    end
  end

  // keys of the entries, and the key being admitted
  logic [POOL_BLOCKS-1:0][COMM_W+GEN_W+SEQ_W+STEP_W+CHUNK_W-1:0] design_key;
  logic [COMM_W+GEN_W+SEQ_W+STEP_W+CHUNK_W-1:0] admit_key;
  always_comb begin
    for (int e = 0; e < POOL_BLOCKS; e++) begin
      design_key[e] = u_pool.key_q[e];
    end
  end
  assign admit_key = {
    admit_comm, gen_t'(admit_gen), seq_t'(admit_seq), step_t'(0), chunk_t'(admit_chunk)
  };

  // shadow entries and blocks
  logic      [  POOL_BLOCKS-1:0]                     valid_q;
  logic      [  POOL_BLOCKS-1:0]                     claimed_q;
  logic      [  POOL_BLOCKS-1:0]                     replaying_q;
  logic      [  POOL_BLOCKS-1:0][ENTRY_BLOCKS_W-1:0] reserved_q;
  logic      [  POOL_BLOCKS-1:0][ENTRY_BLOCKS_W-1:0] taken_q;
  logic      [  POOL_BLOCKS-1:0]                     held_q;
  entry_id_t [  POOL_BLOCKS-1:0]                     holder_q;
  logic                                              fill_open_q;
  entry_id_t                                         fill_id_q;
  logic      [CHUNK_LINES_W-1:0]                     lines_left_q;
  logic      [CHUNK_LINES_W-1:0]                     line_q;

  // pool events, read from inside the pool
  logic                                              free_valid;
  entry_id_t                                         free_id;
  logic                                              take;
  logic      [    POOL_ID_W-1:0]                     take_block;
  assign free_valid    = u_pool.free_valid;
  assign free_id       = u_pool.free_id;
  assign take          = write_valid && (line_q % BLOCK_LINES == 0);
  assign take_block    = u_pool.alloc_block;

  // Matcher contract. An admission fits the free blocks and names as many
  // blocks as its lines need, or one for a header-only packet. Payload lines
  // follow their admission, the last one or a broken one closing the packet,
  // and a new packet is admitted only once the last one is closed. A post
  // claims a hit once, and a replay ends once.
  assign admit_payload = !admit_empty;
  assign write_last    = write_broken || (lines_left_q == CHUNK_LINES_W'(1));
  assign claim_id      = hit_id_m1;

  always_comb begin
    if (rst_n) begin
      if (admit_valid) begin
        assume (entry_free && POOL_COUNT_W'(admit_blocks) <= free_blocks);
        assume (admit_blocks <= ENTRY_BLOCKS_W'(POOL_BLOCKS));
        assume (admit_blocks != '0 && (admit_payload || admit_blocks == ENTRY_BLOCKS_W'(1)));
        assume (admit_lines > CHUNK_LINES_W'(BLOCK_LINES) * (admit_blocks - 1'b1) || !admit_payload);
        assume (admit_lines <= CHUNK_LINES_W'(BLOCK_LINES) * admit_blocks);
        assume (!admit_payload || !fill_open_q || (write_valid && write_last));
      end
      if (write_valid) assume (fill_open_q);
      if (claim_valid) assume (lookup_valid_q && hit_m1 && !claimed_q[hit_id_m1] && !admit_valid);

      // an admission follows a lookup of its key that missed, so no live entry has its key
      for (int e = 0; e < POOL_BLOCKS; e++) begin
        if (admit_valid && valid_q[e] && !u_pool.doomed_q[e]) assume (design_key[e] != admit_key);
      end
      if (replay_done_valid) assume (replaying_q[replay_done_id]);

      // a replay reads every line, so it ends only after the last one is written
      if (replay_done_valid) assume (!(fill_open_q && fill_id_q == replay_done_id));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q      <= '0;
      claimed_q    <= '0;
      replaying_q  <= '0;
      held_q       <= '0;
      holder_q     <= '0;
      reserved_q   <= '0;
      taken_q      <= '0;
      fill_open_q  <= 1'b0;
      fill_id_q    <= '0;
      lines_left_q <= '0;
      line_q       <= '0;
    end else begin
      if (free_valid) begin
        valid_q[free_id] <= 1'b0;
        for (int b = 0; b < POOL_BLOCKS; b++) begin
          if (held_q[b] && holder_q[b] == free_id) begin
            held_q[b] <= 1'b0;
          end
        end
      end
      if (take) begin
        held_q[take_block]   <= 1'b1;
        holder_q[take_block] <= fill_id_q;
        taken_q[fill_id_q]   <= taken_q[fill_id_q] + 1'b1;
      end
      if (write_valid) begin
        lines_left_q <= lines_left_q - 1'b1;
        line_q <= line_q + 1'b1;
        if (write_last) begin
          fill_open_q <= 1'b0;
        end
      end
      if (claim_valid) begin
        claimed_q[claim_id]   <= 1'b1;
        replaying_q[claim_id] <= !claim_release;
      end
      if (replay_done_valid) begin
        replaying_q[replay_done_id] <= 1'b0;
      end
      if (admit_valid) begin
        valid_q[admit_id]     <= 1'b1;
        claimed_q[admit_id]   <= 1'b0;
        replaying_q[admit_id] <= 1'b0;
        reserved_q[admit_id]  <= admit_blocks;
        taken_q[admit_id]     <= '0;
        if (admit_payload) begin
          fill_open_q  <= 1'b1;
          fill_id_q    <= admit_id;
          lines_left_q <= admit_lines;
          line_q       <= '0;
        end
      end
    end
  end

  // blocks reserved and not yet taken, and blocks free in the shadow
  logic [7:0] owed;
  logic [7:0] reserved_total;
  logic [7:0] free_shadow;

  always_comb begin
    owed = '0;
    reserved_total = '0;
    free_shadow = '0;
    for (int e = 0; e < POOL_BLOCKS; e++) begin
      if (valid_q[e]) begin
        reserved_total = reserved_total + 8'(reserved_q[e]);
        owed = owed + 8'(reserved_q[e]) - 8'(taken_q[e]);
      end
    end
    for (int b = 0; b < POOL_BLOCKS; b++) begin
      free_shadow = free_shadow + 8'(!held_q[b]);
    end
  end

  // ownership
  a_entry_matches :
  assert property (@(posedge clk) disable iff (!rst_n) u_pool.valid_q == valid_q);

  a_take_free_block :
  assert property (@(posedge clk) disable iff (!rst_n) !take || !held_q[take_block]);

  a_take_within_reservation :
  assert property (@(posedge clk) disable iff (!rst_n) !take || taken_q[fill_id_q] < reserved_q[fill_id_q]);

  a_free_map :
  assert property (@(posedge clk) disable iff (!rst_n) u_pool.block_free_q == ~held_q);

  // counts
  a_free_blocks :
  assert property (@(posedge clk) disable iff (!rst_n)
      8'(free_blocks) == 8'(POOL_BLOCKS) - reserved_total && reserved_total <= 8'(POOL_BLOCKS));

  a_blocks_cover_reservations :
  assert property (@(posedge clk) disable iff (!rst_n) free_shadow == 8'(free_blocks) + owed);

  // Invariants of the pool that make the properties above inductive. The
  // match register holds at most one live entry because keys are unique.
  count_t [POOL_BLOCKS-1:0] held_by;
  entry_id_t [POOL_BLOCKS-1:0] design_owner;
  logic [POOL_BLOCKS-1:0][ENTRY_BLOCKS_W-1:0] design_blocks;
  always_comb begin
    for (int b = 0; b < POOL_BLOCKS; b++) begin
      design_owner[b]  = u_pool.block_owner_q[b];
      design_blocks[b] = u_pool.info_q[b].blocks;
    end
  end
  always_comb begin
    for (int e = 0; e < POOL_BLOCKS; e++) begin
      held_by[e] = '0;
      for (int b = 0; b < POOL_BLOCKS; b++) begin
        held_by[e] = held_by[e] + count_t'(held_q[b] && holder_q[b] == entry_id_t'(e));
      end
    end
  end
  for (genvar e = 0; e < POOL_BLOCKS; e++) begin : g_pair
    for (genvar f = e + 1; f < POOL_BLOCKS; f++) begin : g_other
      a_keys_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(valid_q[e] && valid_q[f] && !u_pool.doomed_q[e] && !u_pool.doomed_q[f]) ||
          design_key[e] != design_key[f]);
    end
  end
  a_match_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lookup_valid_q || (u_pool.key_match_m1 & (u_pool.key_match_m1 - 1'b1)) == '0);

  for (genvar b = 0; b < POOL_BLOCKS; b++) begin : g_block
    a_holder :
    assert property (@(posedge clk) disable iff (!rst_n)
        !held_q[b] || (design_owner[b] == holder_q[b] && valid_q[holder_q[b]]));
  end
  for (genvar e = 0; e < POOL_BLOCKS; e++) begin : g_entry
    a_info :
    assert property (@(posedge clk) disable iff (!rst_n)
        !valid_q[e] || (design_blocks[e] == reserved_q[e] && count_t'(taken_q[e]) == held_by[e] &&
        taken_q[e] <= reserved_q[e]));
    a_unheld :
    assert property (@(posedge clk) disable iff (!rst_n) valid_q[e] || held_by[e] == '0);
    a_filling :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_pool.filling_q[e] == (fill_open_q && fill_id_q == e));
    a_fill_taken :
    assert property (@(posedge clk) disable iff (!rst_n) !(fill_open_q && fill_id_q == e) ||
        (valid_q[e] && taken_q[e] == ENTRY_BLOCKS_W'((line_q + 7) >> 3) &&
         (16'(line_q) + 16'(lines_left_q)) <= 16'(reserved_q[e]) * 16'(8) && lines_left_q != 0));
    a_done_apart :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(u_pool.done_q[e] && u_pool.replaying_q[e]) && (!replaying_q[e] || (claimed_q[e] && valid_q[e])) &&
        (!u_pool.done_q[e] || (valid_q[e] && claimed_q[e])));
    a_replaying :
    assert property (@(posedge clk) disable iff (!rst_n) u_pool.replaying_q[e] == (valid_q[e] && replaying_q[e]));
  end
  a_fill_state :
  assert property (@(posedge clk) disable iff (!rst_n) u_pool.fill_active_q == fill_open_q &&
      (!fill_open_q || (u_pool.fill_id_q == fill_id_q && u_pool.fill_line_q == line_q)));

  // an entry released while it is filled keeps its slot until the last line
  a_free_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n) !free_valid || !(fill_open_q && fill_id_q == free_id));

  // reachability
  c_release_filling :
  cover property (@(posedge clk) disable iff (!rst_n) claim_valid && claim_release &&
      fill_open_q && fill_id_q == claim_id);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) held_q == '1 && free_valid);

  // a header-only entry, which took no block of the map, gives its reserved block back
  c_header_block :
  cover property (@(posedge clk) disable iff (!rst_n)
      free_valid && taken_q[free_id] == '0 && reserved_q[free_id] == ENTRY_BLOCKS_W'(1));

  c_reuse :
  cover property (@(posedge clk) disable iff (!rst_n) take && taken_q[fill_id_q] == 1 &&
      free_blocks == '0 && claimed_q != '0);

endmodule
