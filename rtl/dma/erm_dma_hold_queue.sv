// Show-ahead queue with its data in a two-port RAM and its tags in flops. The RAM answers a
// cycle after the read, so the oldest lines wait in a two-line output stage that is filled
// ahead of the pops, and a line pushed while nothing older waits outside that stage goes
// straight into it. The queue's head is the first staged line or the line read in the cycle
// before, so ports behave exactly as those of erm_fifo: a push is at the head in the next
// cycle at the earliest, and the head moves on in every cycle of a pop.
module erm_dma_hold_queue #(
    parameter type tag_t = logic [7:0],
    parameter type data_t = logic [31:0],
    parameter int unsigned DEPTH = 8,
    localparam int unsigned TAG_W = $bits(tag_t),
    localparam int unsigned DATA_W = $bits(data_t),
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              push_valid,
    output logic              push_ready,
    input  tag_t              push_tag,
    input  data_t             push_data,
    output logic              pop_valid,
    input  logic              pop_ready,
    output tag_t              pop_tag,
    output data_t             pop_data,
    output logic  [CNT_W-1:0] fill_count
);

  localparam int unsigned STAGES = 2;
  localparam int unsigned STAGE_CNT_W = $clog2(STAGES + 1);

  logic  [      TAG_W-1:0] tag_q         [ DEPTH];
  logic  [      PTR_W-1:0] wr_ptr_q;
  logic  [      PTR_W-1:0] rd_ptr_q;
  logic  [      PTR_W-1:0] fetch_ptr_q;
  logic  [      CNT_W-1:0] count_q;

  data_t                   stage_q       [STAGES];
  logic  [STAGE_CNT_W-1:0] stage_count_q;
  logic                    inflight_q;
  logic  [      CNT_W-1:0] ahead;
  logic                    room;

  logic                    push_fire;
  logic                    pop_fire;
  logic                    bypass;
  logic                    ram_wr_en;
  logic                    ram_rd_en;
  data_t                   ram_rd_data;
  data_t                   stage_next    [STAGES];
  logic                    stage_load;

  assign push_ready = (count_q != CNT_W'(DEPTH));
  assign pop_valid = (count_q != '0);
  assign push_fire = push_valid && push_ready;
  assign pop_fire = pop_valid && pop_ready;
  assign fill_count = count_q;

  // Lines staged or in flight are always the oldest ones. A line is read from the RAM when
  // it has been written there and the stage has room for it, counting the read in flight.
  assign ahead = CNT_W'(stage_count_q) + CNT_W'(inflight_q);
  assign room = (ahead < CNT_W'(STAGES));
  assign ram_rd_en = (count_q != ahead) && room;
  assign bypass = push_fire && (count_q == ahead) && room;
  assign ram_wr_en = push_fire && !bypass;

  // tags
  always_ff @(posedge clk) begin
    if (push_fire) begin
      tag_q[wr_ptr_q] <= push_tag;
    end
  end

  if (DEPTH == (1 << PTR_W)) begin : g_tag_full
    assign pop_tag = tag_t'(tag_q[rd_ptr_q]);
  end else begin : g_tag_guarded
    assign pop_tag = tag_t'((rd_ptr_q < PTR_W'(DEPTH)) ? tag_q[rd_ptr_q] : tag_q[0]);
  end

  // data
  erm_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(wr_ptr_q),
      .wr_data(push_data),
      .rd_en  (ram_rd_en),
      .rd_addr(fetch_ptr_q),
      .rd_data(ram_rd_data)
  );

  assign pop_data = (stage_count_q != '0) ? stage_q[0] : ram_rd_data;

  // Output stage: staged lines, then the line read last cycle, then the line bypassed now,
  // less the head when it pops. No more than two of them are ever waiting.
  always_comb begin
    for (int unsigned slot = 0; slot < STAGES; slot++) begin
      logic [STAGE_CNT_W-1:0] position;
      position = STAGE_CNT_W'(slot) + STAGE_CNT_W'(pop_fire);
      if (position < stage_count_q) begin
        stage_next[slot] = stage_q[position[0]];
      end else if (inflight_q && (position == stage_count_q)) begin
        stage_next[slot] = ram_rd_data;
      end else begin
        stage_next[slot] = push_data;
      end
    end
  end

  assign stage_load = pop_fire || inflight_q || bypass;

  always_ff @(posedge clk) begin
    if (stage_load) begin
      stage_q <= stage_next;
    end
  end

  // pointers and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q      <= '0;
      rd_ptr_q      <= '0;
      fetch_ptr_q   <= '0;
      count_q       <= '0;
      stage_count_q <= '0;
      inflight_q    <= 1'b0;
    end else begin
      if (push_fire) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop_fire) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      if (ram_rd_en || bypass) begin
        fetch_ptr_q <= (fetch_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : fetch_ptr_q + 1'b1;
      end
      if (push_fire != pop_fire) begin
        count_q <= push_fire ? count_q + 1'b1 : count_q - 1'b1;
      end
      if (stage_load) begin
        stage_count_q <= stage_count_q + STAGE_CNT_W'(inflight_q) + STAGE_CNT_W'(bypass) -
            STAGE_CNT_W'(pop_fire);
      end
      inflight_q <= ram_rd_en;
    end
  end

endmodule
