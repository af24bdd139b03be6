// Pool users of the communicator table, one slot per stored pool entry
//
// Only pool entries can be users of a generation ahead of the active one, and
// a commit's new generation may be short of theirs, equal to it or past it.
// Each pool user therefore holds a slot with its communicator and generation,
// and a commit counts the slots of its new generation and of those ahead of it
// to split its communicator's users exactly. The pool's events arrive in
// order, so there are never more users than pool entries.
module erm_comm_pool_users
  import erm_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(POOL_BLOCKS + 1)
) (
    input logic clk,
    input logic rst_n,

    // a pool user counts in or out
    input logic     user_valid,
    input logic     user_inc,
    input comm_id_t user_comm,
    input gen_t     user_gen,

    // users of a commit's communicator
    input  comm_id_t               query_comm,
    input  gen_t                   query_gen,
    output logic     [COUNT_W-1:0] query_equal,
    output logic     [COUNT_W-1:0] query_ahead
);

  localparam int unsigned N_SLOTS = POOL_BLOCKS;

  logic     [N_SLOTS-1:0] valid_q;
  comm_id_t               comm_q         [N_SLOTS];
  gen_t                   gen_q          [N_SLOTS];

  logic     [N_SLOTS-1:0] add_hot;
  logic     [N_SLOTS-1:0] remove_match;
  logic     [N_SLOTS-1:0] remove_hot;
  logic     [N_SLOTS-1:0] query_comm_hit;

  // first free slot and first slot of the leaving key
  always_comb begin
    add_hot = '0;
    remove_hot = '0;
    for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
      remove_match[slot] = valid_q[slot] && (comm_q[slot] == user_comm) &&
          (gen_q[slot] == user_gen);
    end
    for (int slot = N_SLOTS - 1; slot >= 0; slot--) begin
      if (!valid_q[slot]) begin
        add_hot = N_SLOTS'(1) << slot;
      end
      if (remove_match[slot]) begin
        remove_hot = N_SLOTS'(1) << slot;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (user_valid) begin
      valid_q <= user_inc ? (valid_q | add_hot) : (valid_q & ~remove_hot);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
      if (user_valid && user_inc && add_hot[slot]) begin
        comm_q[slot] <= user_comm;
        gen_q[slot]  <= user_gen;
      end
    end
  end

  // users of the new generation and ahead of it
  always_comb begin
    query_equal = '0;
    query_ahead = '0;
    for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
      query_comm_hit[slot] = valid_q[slot] && (comm_q[slot] == query_comm);
      query_equal = query_equal + COUNT_W'(query_comm_hit[slot] && (gen_q[slot] == query_gen));
      query_ahead = query_ahead +
          COUNT_W'(query_comm_hit[slot] && gen_ahead(query_gen, gen_q[slot]));
    end
  end

endmodule
