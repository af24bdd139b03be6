// Functional coverage, sampled at the ports, the registers and the model

typedef class tb_expect;
typedef class tb_coll;
typedef class tb_scoreboard;

// what the testbench knew of a collective when it prepared it
class tb_cov_coll;
  int dtype;
  int op;
  bit ftz;
  int mode;
  int length;
  int nranks;
  int chunk_bytes;
  int chunks;
  int hd_chunks;
  bit uses_hd;
  bit barrier;
  int src_offset;
  int dst_offset;
  bit in_place;
  bit sampled;
endclass

class tb_cov;
  static tb_cov current;

  bit ai_build;
  tb_scoreboard sb;

  // bin names of every point, and the hits of this test
  string points[$];
  string bin_names[string][$];
  int unsigned hits[string][int];

  // collectives and commands as posted
  tb_cov_coll coll_info[tb_coll];
  int tag_opcode[longint unsigned];
  int tag_comm[longint unsigned];
  bit live_tags[longint unsigned];
  int live_count[MAX_ENGINES];

  // per engine and communicator, from the register writes and completions
  int quota[MAX_ENGINES][int];
  bit comm_valid[MAX_ENGINES][int];
  int active_gen[MAX_ENGINES][int];
  int undrained_gen[MAX_ENGINES][int];
  longint unsigned commit_done[MAX_ENGINES][int];
  int unsigned drain_quiet[MAX_ENGINES];
  bit unposted_data[MAX_ENGINES][int];
  bit [31:0] counter_seen[MAX_ENGINES][int][int];

  // receive side: abort packets and sent steps, by engine and collective key
  longint unsigned abort_seen[longint unsigned];
  bit step_sent[longint unsigned];

  // halving-doubling pairs, by engine, collective, step and chunk
  bit partner_in[longint unsigned];
  bit first_out[longint unsigned];
  bit retry_after_close[longint unsigned];
  bit chunk_sends[longint unsigned];

  // interrupt moderation of every queue
  int mod_count[MAX_ENGINES][N_CQ];
  int mod_timer[MAX_ENGINES][N_CQ];
  int since_event[MAX_ENGINES][N_CQ];
  longint unsigned oldest_unsignalled[MAX_ENGINES][N_CQ];

  covergroup cg_type with function sample (int dtype, int op, bit ai);
    cp_dtype: coverpoint dtype {bins dtype[] = {[0 : 7]};}
    cp_op: coverpoint op {bins op[] = {[0 : 10]};}
    cp_build: coverpoint ai {bins build[] = {0, 1};}
    x_type: cross cp_dtype, cp_op, cp_build;
  endgroup

  covergroup cg_ftz with function sample (int dtype, bit ftz, bit ai);
    cp_dtype: coverpoint dtype {bins dtype[] = {[0 : 3]};}
    cp_ftz: coverpoint ftz {bins ftz[] = {0, 1};}
    cp_build: coverpoint ai {bins build[] = {0, 1};}
    x_ftz: cross cp_dtype, cp_ftz, cp_build;
  endgroup

  // every other point: its number and the bin's index in bin_names
  covergroup cg_point with function sample (int point, int index);
    cp_point: coverpoint point {bins point[] = {[0 : 23]};}
    cp_index: coverpoint index {bins index[] = {[0 : 15]};}
    x_point: cross cp_point, cp_index;
  endgroup

  function new(bit ai_build);
    string dtypes[8] = '{"fp64", "fp32", "fp16", "bf16", "int32", "uint32", "int64", "uint64"};
    string ops[11] = '{
        "sum",
        "min",
        "max",
        "band",
        "bor",
        "bxor",
        "land",
        "lor",
        "lxor",
        "minloc",
        "maxloc"
    };
    this.ai_build = ai_build;
    cg_type = new();
    cg_ftz = new();
    cg_point = new();
    foreach (drain_quiet[e]) drain_quiet[e] = 4096;

    // datatype by operation by build, supported cells only
    for (int build = 0; build < 2; build++) begin
      for (int dtype = 0; dtype < 8; dtype++) begin
        for (int op = 0; op <= 10; op++) begin
          if (supported(build[0], dtype, op))
            add_bin("type", {build ? "ai." : "hpc.", dtypes[dtype], ".", ops[op]});
        end
      end
    end
    for (int build = 0; build < 2; build++) begin
      for (int dtype = 0; dtype < 4; dtype++) begin
        if (!supported(build[0], dtype, 0)) continue;
        add_bin("ftz", {build ? "ai." : "hpc.", dtypes[dtype], ".ftz_off"});
        add_bin("ftz", {build ? "ai." : "hpc.", dtypes[dtype], ".ftz_on"});
      end
    end
    add_bins("values", '{"special_float", "int_any_bits", "loc_ties"});
    add_bins("p_class", '{"p1", "p2", "pow2_minus_1", "pow2", "pow2_plus_1", "other"});
    add_bins("p_size", '{"up_to_8", "9_to_64", "65_to_1024", "1025_to_4095", "4096"});
    add_bins("algorithm",
             '{
                 "barrier",
                 "copy_p1",
                 "fold",
                 "doubling",
                 "halving_doubling",
                 "trailing_segment",
                 "hd_with_fold",
                 "post_fold"
             });
    add_bins("length",
             '{
                 "one_element",
                 "below_line",
                 "below_chunk",
                 "many_chunks",
                 "over_64k",
                 "over_256k",
                 "over_512k"
             });
    add_bins("chunk", '{"1k", "2k", "4k", "8k", "16k"});
    add_bins("layout", '{"aligned", "src_unaligned", "dst_unaligned", "in_place"});
    add_bins("early", '{"fold", "doubling", "halving", "allgather", "post_fold"});
    add_bins("retry", '{"quota_zero", "quota_full", "resend_scratch", "resend_host_fold"});
    add_bins("commit",
             '{"create", "under_traffic", "drain_wait", "gen_busy", "gen_wrap", "no_shadow"});
    add_bins(
        "abort",
        '{"destroy_idle", "destroy_live", "destroy_pool", "watchdog", "peer_abort", "early_abort"});
    add_bins("status",
             '{
                 "ok",
                 "unsupported",
                 "bad_command",
                 "invalid_comm",
                 "gen_busy",
                 "abort_destroy",
                 "abort_watchdog",
                 "peer_abort",
                 "mismatch"
             });
    add_bins("drop",
             '{
                 "stale_drop",
                 "duplicate",
                 "seq_drop",
                 "invalid_comm",
                 "malformed",
                 "pool_full",
                 "early_abort_drop"
             });
    add_bins("queue", '{"cq_full", "irq_count", "irq_timer"});
    add_bins("inflight", '{"up_to_8", "9_to_32", "33_to_63", "64"});
    add_bins("reset", '{"mid_traffic"});
    add_bins("destroy",
             '{"queued_load", "queued_send", "queued_holdoff", "started_packet", "commit_check"});
    add_bins("hd_pairs", '{"early_refetch_after_close", "early_refetch_in_place", "pair_ahead_of_step"});
    add_bins("fp8",
             '{
                 "e4m3",
                 "e5m2",
                 "min_max",
                 "dst_fp32",
                 "dst_narrowed",
                 "subnormal_result",
                 "e4m3_saturation",
                 "e5m2_overflow",
                 "nan_result",
                 "infinity_in",
                 "in_place_narrowed",
                 "hd_fold_narrowed",
                 "round_tie",
                 "e4m3_to_fp32",
                 "e4m3_to_e4m3",
                 "e5m2_to_fp32",
                 "e5m2_to_e5m2"
             });
  endfunction

  // the support table of the interface, written out again here
  static function bit supported(bit ai, int dtype, int op);
    if (ai) return dtype inside {1, 2, 3} && op inside {0, 1, 2};
    if (dtype inside {2, 3} || dtype > 7 || op > 10) return 1'b0;
    if (op <= 2) return 1'b1;
    if (dtype <= 1) return 1'b0;
    if (op <= 8) return 1'b1;
    return dtype inside {4, 6};
  endfunction

  function void add_bin(string point, string name);
    if (!bin_names.exists(point)) points.push_back(point);
    bin_names[point].push_back(name);
  endfunction

  function void add_bins(string point, string names[$]);
    foreach (names[i]) add_bin(point, names[i]);
  endfunction

  function int point_number(string point);
    foreach (points[i]) if (points[i] == point) return i;
    return -1;
  endfunction

  function void hit(string point, string name);
    string names[$];
    int index = -1;
    if (!bin_names.exists(point)) begin
      tb_report::fail({"testbench: no cover point ", point});
      return;
    end
    names = bin_names[point];
    foreach (names[i]) if (names[i] == name) index = i;
    if (index < 0) begin
      tb_report::fail({"testbench: no bin ", name, " in cover point ", point});
      return;
    end
    if (hits.exists(point) && hits[point].exists(index)) hits[point][index]++;
    else hits[point][index] = 1;
    if (point != "type" && point != "ftz") cg_point.sample(point_number(point), index);
  endfunction

  // one line per declared bin, then an end marker that the report script requires
  function void report(string test_name);
    int unsigned total = 0;
    int unsigned hit_bins = 0;
    foreach (points[p]) begin
      string point = points[p];
      string names[$] = bin_names[point];
      foreach (names[i]) begin
        int unsigned count = hits.exists(point) && hits[point].exists(i) ? hits[point][i] : 0;
        $display("FCOV %s %s %0d", point, names[i], count);
        total++;
        if (count != 0) hit_bins++;
      end
    end
    $display("FCOV_END %s %0d of %0d bins", test_name, hit_bins, total);
  endfunction

  // sampling

  static function string dtype_name(int dtype);
    string names[8] = '{"fp64", "fp32", "fp16", "bf16", "int32", "uint32", "int64", "uint64"};
    return names[dtype&7];
  endfunction

  static function string op_name(int op);
    string names[11] = '{
        "sum",
        "min",
        "max",
        "band",
        "bor",
        "bxor",
        "land",
        "lor",
        "lxor",
        "minloc",
        "maxloc"
    };
    return op <= 10 ? names[op] : "sum";
  endfunction

  static function int pow2_floor(int p);
    int q = 1;
    while (q * 2 <= p) q *= 2;
    return q;
  endfunction

  static function bit gen_ahead(int from, int to);
    int distance = (to - from + 256) % 256;
    return distance >= 1 && distance <= 127;
  endfunction

  function void prepared(tb_coll coll, int dtype, int op, bit ftz, int mode, int length,
                         int chunk_bytes, int src_offset, int dst_offset, bit in_place,
                         bit barrier);
    tb_cov_coll info = new();
    info.dtype = dtype;
    info.op = op;
    info.ftz = ftz;
    info.mode = mode;
    info.length = barrier ? 0 : length;
    info.nranks = coll.nranks;
    info.chunk_bytes = chunk_bytes;
    info.chunks = erm_dpi_coll_info(coll.model, INFO_CHUNKS);
    info.uses_hd = erm_dpi_coll_info(coll.model, INFO_HD) != 0;
    info.hd_chunks = erm_dpi_coll_info(coll.model, INFO_HD_CHUNKS);
    info.barrier = barrier;
    info.src_offset = src_offset;
    info.dst_offset = dst_offset;
    info.in_place = in_place;
    coll_info[coll] = info;
  endfunction

  function void posted(int engine, erm_cmd_t cmd, tb_expect ex);
    int comm = int'(cmd.comm);
    int live;
    tag_opcode[cmd.user_tag] = int'(cmd.opcode);
    tag_comm[cmd.user_tag]   = comm;
    if ((cmd.opcode == OPC_ALLREDUCE || cmd.opcode == OPC_BARRIER) && ex.allowed[0] == ST_OK) begin
      live_tags[cmd.user_tag] = 1'b1;
      live_count[engine]++;
      live = live_count[engine];
      unposted_data[engine][comm] = 1'b0;
      if (live >= 64) hit("inflight", "64");
      else if (live >= 33) hit("inflight", "33_to_63");
      else if (live >= 9) hit("inflight", "9_to_32");
      else hit("inflight", "up_to_8");
    end
    if (cmd.opcode == OPC_COMMIT && ex.allowed[0] == ST_OK && comm_valid[engine].exists(
            comm
        ) && comm_valid[engine][comm]) begin
      if (live_on_comm(engine, comm, ex.tag)) hit("commit", "under_traffic");
      if (undrained_gen[engine].exists(
              comm
          ) && undrained_gen[engine][comm] >= 0 && !gen_ahead(
              undrained_gen[engine][comm], int'(cmd.new_gen)
          ) && tb_cycle < commit_done[engine][comm] + drain_quiet[engine])
        hit("commit", "drain_wait");
    end
  endfunction

  // a collective of the communicator posted on this engine and not yet completed
  function bit live_on_comm(int engine, int comm, longint unsigned except_tag);
    foreach (sb.expects[tag]) begin
      tb_expect ex = sb.expects[tag];
      if (tag == except_tag || ex.engine != engine || ex.done || ex.coll == null) continue;
      if (ex.coll.comm == comm) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void completed(tb_expect ex, erm_cpl_t entry);
    string names[9] = '{
        "ok",
        "unsupported",
        "bad_command",
        "invalid_comm",
        "gen_busy",
        "abort_destroy",
        "abort_watchdog",
        "peer_abort",
        "mismatch"
    };
    int status = int'(entry.status);
    int engine = ex.engine;
    if (live_tags.exists(ex.tag)) begin
      live_tags.delete(ex.tag);
      live_count[engine]--;
    end
    if (status <= 8) hit("status", names[status]);
    if (tag_opcode.exists(ex.tag) && tag_opcode[ex.tag] == int'(OPC_COMMIT))
      commit_completed(engine, tag_comm[ex.tag], status, int'(entry.gen));
    if (status == int'(ST_ABORT_WATCHDOG)) hit("abort", "watchdog");
    if (status == int'(ST_PEER_ABORT)) begin
      longint unsigned key = tb_scoreboard::coll_key(
          int'(tag_comm[ex.tag]), int'(entry.gen), int'(entry.seq)
      );
      key = (longint'(engine) << 48) | key;
      hit("abort", "peer_abort");
      if (abort_seen.exists(key) && abort_seen[key] < ex.post_cycle) hit("abort", "early_abort");
    end
    if (ex.coll != null && status == int'(ST_OK) && coll_info.exists(ex.coll))
      coll_completed(ex.coll, coll_info[ex.coll]);
  endfunction

  function void commit_completed(int engine, int comm, int status, int gen);
    bit valid = comm_valid[engine].exists(comm) && comm_valid[engine][comm];
    if (status == int'(ST_GEN_BUSY)) hit("commit", "gen_busy");
    if (status == int'(ST_BAD_COMMAND)) hit("commit", "no_shadow");
    if (status != int'(ST_OK)) return;
    if (!valid) begin
      hit("commit", "create");
      undrained_gen[engine][comm] = -1;
    end else begin
      if (gen < active_gen[engine][comm]) hit("commit", "gen_wrap");
      undrained_gen[engine][comm] = active_gen[engine][comm];
    end
    comm_valid[engine][comm]  = 1'b1;
    active_gen[engine][comm]  = gen;
    commit_done[engine][comm] = tb_cycle;
  endfunction

  function void coll_completed(tb_coll coll, tb_cov_coll info);
    int p = info.nranks;
    int pow2 = pow2_floor(p);
    int length = info.length;
    if (info.sampled) return;
    info.sampled = 1'b1;

    // datatype, operation, flush and values
    if (!info.barrier && info.dtype inside {8, 9}) begin
      fp8_completed(coll, info);
    end else if (!info.barrier) begin
      cg_type.sample(info.dtype, info.op, ai_build);
      if (supported(ai_build, info.dtype, info.op))
        hit("type", {ai_build ? "ai." : "hpc.", dtype_name(info.dtype), ".", op_name(info.op)});
      if (info.dtype <= 3) begin
        cg_ftz.sample(info.dtype, info.ftz, ai_build);
        hit("ftz", {
            ai_build ? "ai." : "hpc.", dtype_name(info.dtype), info.ftz ? ".ftz_on" : ".ftz_off"});
        if (info.mode == 2) hit("values", "special_float");
      end else if (info.op >= 9) begin
        if (info.mode == 0 && p > 1) hit("values", "loc_ties");
      end else if (info.mode == 1) begin
        hit("values", "int_any_bits");
      end
    end

    // rank count
    if (p == 1) hit("p_class", "p1");
    else if (p == 2) hit("p_class", "p2");
    else if (p == pow2) hit("p_class", "pow2");
    else if (p + 1 == 2 * pow2) hit("p_class", "pow2_minus_1");
    else if (p == pow2 + 1) hit("p_class", "pow2_plus_1");
    else hit("p_class", "other");
    if (p <= 8) hit("p_size", "up_to_8");
    else if (p <= 64) hit("p_size", "9_to_64");
    else if (p <= 1024) hit("p_size", "65_to_1024");
    else if (p < 4096) hit("p_size", "1025_to_4095");
    else hit("p_size", "4096");

    // algorithm
    if (info.barrier) hit("algorithm", "barrier");
    if (p == 1) begin
      if (!info.barrier) hit("algorithm", "copy_p1");
    end else begin
      if (p != pow2) begin
        hit("algorithm", "fold");
        hit("algorithm", "post_fold");
      end
      if (info.uses_hd) begin
        hit("algorithm", "halving_doubling");
        if (p != pow2) hit("algorithm", "hd_with_fold");
        if (info.hd_chunks < info.chunks) begin
          hit("algorithm", "trailing_segment");
          if (pow2 >= 2) hit("algorithm", "doubling");
        end
      end else if (pow2 >= 2) begin
        hit("algorithm", "doubling");
      end
    end
    if (info.barrier) return;

    // vector and its buffers
    if (length == elem_bytes(info.dtype, info.op)) hit("length", "one_element");
    if (length < LINE_BYTES) hit("length", "below_line");
    else if (length < info.chunk_bytes) hit("length", "below_chunk");
    else if (length > info.chunk_bytes) hit("length", "many_chunks");
    if (length > 512 * 1024) hit("length", "over_512k");
    else if (length > 256 * 1024) hit("length", "over_256k");
    else if (length > 64 * 1024) hit("length", "over_64k");
    case (info.chunk_bytes)
      1024: hit("chunk", "1k");
      2048: hit("chunk", "2k");
      4096: hit("chunk", "4k");
      8192: hit("chunk", "8k");
      default: hit("chunk", "16k");
    endcase
    if (info.in_place) hit("layout", "in_place");
    else if (info.src_offset % LINE_BYTES != 0) hit("layout", "src_unaligned");
    if (!info.in_place && info.dst_offset % LINE_BYTES != 0) hit("layout", "dst_unaligned");
    if (!info.in_place && info.src_offset % LINE_BYTES == 0 && info.dst_offset % LINE_BYTES == 0)
      hit("layout", "aligned");
  endfunction

  // Narrowing cases come from the model's FP32 sums, which the engine never shows.
  function void fp8_completed(tb_coll coll, tb_cov_coll info);
    int pow2 = pow2_floor(info.nranks);
    bit narrow;
    int cases;
    if (coll.model == null) return;
    narrow = erm_dpi_coll_info(coll.model, INFO_NARROW) != 0;
    hit("fp8", info.dtype == 8 ? "e4m3" : "e5m2");
    if (info.op != 0) hit("fp8", "min_max");
    hit("fp8", narrow ? "dst_narrowed" : "dst_fp32");
    hit("fp8", {info.dtype == 8 ? "e4m3_to_" : "e5m2_to_",
                narrow ? (info.dtype == 8 ? "e4m3" : "e5m2") : "fp32"});
    if (!narrow) return;
    if (info.in_place) hit("fp8", "in_place_narrowed");
    if (info.uses_hd && info.nranks != pow2) hit("fp8", "hd_fold_narrowed");
    cases = erm_dpi_coll_narrow_cases(coll.model);
    if (cases[0]) hit("fp8", "subnormal_result");
    if (cases[1]) hit("fp8", "e4m3_saturation");
    if (cases[2]) hit("fp8", "e5m2_overflow");
    if (cases[3]) hit("fp8", "nan_result");
    if (cases[4]) hit("fp8", "infinity_in");
    if (cases[5]) hit("fp8", "round_tie");
  endfunction

  static function int elem_bytes(int dtype, int op);
    int size = dtype inside {0, 6, 7} ? 8 : dtype inside {2, 3} ? 2 : dtype inside {8, 9} ? 1 : 4;
    if (op >= 9) size *= 2;
    return size;
  endfunction

  // a data packet's step kind at its receiver
  function string step_kind(tb_coll coll, erm_hdr_t hdr);
    int step = int'(hdr.step);
    int pow2 = pow2_floor(coll.nranks);
    tb_cov_coll info;
    if (step == STEP_FOLD) return "fold";
    if (step == STEP_POSTFOLD) return "post_fold";
    if (step >= 33) return "allgather";
    if (!coll_info.exists(coll)) return "doubling";
    info = coll_info[coll];
    if (int'(hdr.chunk) < info.hd_chunks) return "halving";
    return "doubling";
  endfunction

  static function longint unsigned sent_key(int engine, longint unsigned coll_key, int step);
    return (longint'(engine) << 56) | (longint'(step) << 40) | coll_key;
  endfunction

  static function longint unsigned pair_key(int engine, longint unsigned coll_key, int step,
                                            int chunk);
    return (longint'(engine) << 56) | (longint'(step) << 50) | (longint'(chunk) << 34) | coll_key;
  endfunction

  static function int log2_floor(int value);
    int bits = 0;
    while ((2 << bits) <= value) bits++;
    return bits;
  endfunction

  // A halving step-0 pair (header step 1 of a whole chunk that runs halving-doubling) whose
  // ranks are both survivors that did not take a fold, so its send may leave early.
  static function bit early_pair(int nranks, int hd_chunks, int rank, int step, int chunk);
    int pow2 = pow2_floor(nranks);
    int folded = nranks - pow2;
    int survivor;
    if (step != 1 || pow2 < 2 || chunk >= hd_chunks) return 1'b0;
    if (rank < 2 * folded && rank % 2 == 1) return 1'b0;
    survivor = rank < 2 * folded ? rank / 2 : rank - folded;
    return survivor >= folded && (survivor ^ (pow2 / 2)) >= folded;
  endfunction

  // position of a header step in the halving-doubling order, -1 outside it
  static function int hd_order(int pow2, int step);
    int levels = log2_floor(pow2);
    if (step >= 1 && step <= levels) return step - 1;
    if (step >= 33 && step < 33 + levels) return levels + step - 33;
    return -1;
  endfunction

  function int rank_of(tb_coll coll, int engine);
    foreach (coll.engines[r]) if (coll.engines[r] == engine) return r;
    return -1;
  endfunction

  // Sends of one chunk in halving-doubling order: a first send of a step that leaves before
  // the chunk's send of the step ahead of it, and resends of early step-0 sends.
  function void hd_tx(tb_packet pkt, tb_coll coll, longint unsigned key);
    tb_cov_coll info;
    int pow2 = pow2_floor(coll.nranks);
    int step = int'(pkt.hdr.step);
    int chunk = int'(pkt.hdr.chunk);
    int order = hd_order(pow2, step);
    int rank = rank_of(coll, pkt.src);
    if (!coll_info.exists(coll) || rank < 0 || order < 0) return;
    info = coll_info[coll];
    if (chunk >= info.hd_chunks) return;
    if (pkt.hdr.flags[HDR_FLAG_RESEND]) begin
      if (!early_pair(coll.nranks, info.hd_chunks, rank, step, chunk)) return;
      if (retry_after_close.exists(pair_key(pkt.src, key, step, chunk)))
        hit("hd_pairs", "early_refetch_after_close");
      if (info.in_place) hit("hd_pairs", "early_refetch_in_place");
      return;
    end
    first_out[pair_key(pkt.src, key, step, chunk)] = 1'b1;
    if (order > 0) begin
      int previous = step == 33 ? log2_floor(pow2) : step - 1;
      if (!chunk_sends.exists(pair_key(pkt.src, key, previous, chunk)))
        hit("hd_pairs", "pair_ahead_of_step");
    end
    chunk_sends[pair_key(pkt.src, key, step, chunk)] = 1'b1;
  endfunction

  // A retry for an early step-0 send that arrives once the partner's data of the pair is in
  // and the send has left, which closed the pair under the source-hold rule.
  function void hd_rx(int engine, tb_packet pkt, tb_coll coll, longint unsigned key);
    tb_cov_coll info;
    int step = int'(pkt.hdr.step);
    int chunk = int'(pkt.hdr.chunk);
    int rank = rank_of(coll, engine);
    if (!coll_info.exists(coll) || rank < 0) return;
    info = coll_info[coll];
    if (!early_pair(coll.nranks, info.hd_chunks, rank, step, chunk)) return;
    if (pkt.hdr.pkt_type == PKT_DATA) begin
      partner_in[pair_key(engine, key, step, chunk)] = 1'b1;
    end else if (pkt.hdr.pkt_type == PKT_RETRY) begin
      if (first_out.exists(pair_key(engine, key, step, chunk)) &&
          partner_in.exists(pair_key(engine, key, step, chunk)))
        retry_after_close[pair_key(engine, key, step, chunk)] = 1'b1;
    end
  endfunction

  function void tx_packet(tb_packet pkt, tb_coll coll);
    int comm = int'(pkt.hdr.comm);
    longint unsigned key = tb_scoreboard::coll_key(comm, int'(pkt.hdr.gen), int'(pkt.hdr.seq));
    if (pkt.hdr.pkt_type == PKT_DATA) begin
      hd_tx(pkt, coll, key);
      step_sent[sent_key(pkt.src, key, int'(pkt.hdr.step))] = 1'b1;
      if (pkt.hdr.flags[HDR_FLAG_RESEND])
        hit("retry", pkt.hdr.step == STEP_FOLD ? "resend_host_fold" : "resend_scratch");
    end else if (pkt.hdr.pkt_type == PKT_RETRY && quota[pkt.src].exists(comm)) begin
      hit("retry", quota[pkt.src][comm] == 0 ? "quota_zero" : "quota_full");
    end
  endfunction

  function void rx_packet(int engine, tb_packet pkt, tb_coll coll);
    longint unsigned key = tb_scoreboard::coll_key(
        int'(pkt.hdr.comm), int'(pkt.hdr.gen), int'(pkt.hdr.seq)
    );
    int rank = -1;
    string kind;
    bit posted_here;
    if (pkt.hdr.pkt_type == PKT_ABORT) begin
      longint unsigned engine_key = (longint'(engine) << 48) | key;
      if (!abort_seen.exists(engine_key)) abort_seen[engine_key] = tb_cycle;
      return;
    end
    if (coll != null) hd_rx(engine, pkt, coll, key);
    if (pkt.hdr.pkt_type != PKT_DATA || coll == null) return;
    foreach (coll.engines[r]) if (coll.engines[r] == engine) rank = r;
    if (rank < 0) return;
    posted_here = coll.expects[rank] != null;
    if (!posted_here) unposted_data[engine][coll.comm] = 1'b1;
    kind = step_kind(coll, pkt.hdr);
    if (!posted_here) hit("early", kind);
    else if (kind inside {"doubling", "halving", "allgather"} && !step_sent.exists(
            sent_key(engine, key, int'(pkt.hdr.step))
        ))
      hit("early", kind);
  endfunction

  function void shadowed(int engine, int comm, int comm_quota);
    quota[engine][comm] = comm_quota;
  endfunction

  function void destroyed(int engine, int comm);
    if (unposted_data[engine].exists(comm) && unposted_data[engine][comm])
      hit("abort", "destroy_pool");
    else if (live_on_comm(engine, comm, 0)) hit("abort", "destroy_live");
    else hit("abort", "destroy_idle");
    comm_valid[engine][comm] = 1'b0;
    unposted_data[engine][comm] = 1'b0;
  endfunction

  // A destroy test names the work of the aborted contexts that it saw queued at the ports.
  function void destroy_case(string kind);
    hit("destroy", kind);
  endfunction

  function void counter_read(int engine, int comm, int index, bit [31:0] value);
    string names[12] = '{
        "stale_drop",
        "duplicate",
        "",
        "",
        "",
        "",
        "",
        "seq_drop",
        "invalid_comm",
        "malformed",
        "pool_full",
        "early_abort_drop"
    };
    int scope = index >= 8 ? -1 : comm;
    bit [31:0] previous = 0;
    if (index < 0 || index > 11) return;
    if (counter_seen[engine].exists(scope) && counter_seen[engine][scope].exists(index))
      previous = counter_seen[engine][scope][index];
    counter_seen[engine][scope][index] = value;
    if (names[index] != "" && value != previous) hit("drop", names[index]);
  endfunction

  function void queue_setup(int engine, int q, int count, int timer);
    mod_count[engine][q]   = count == 0 ? 1 : count;
    mod_timer[engine][q]   = timer;
    since_event[engine][q] = 0;
  endfunction

  function void entry_written(int engine, longint unsigned tag);
    int q;
    if (!sb.expects.exists(tag)) return;
    q = sb.expects[tag].cq;
    if (since_event[engine][q] == 0) oldest_unsignalled[engine][q] = tb_cycle;
    since_event[engine][q]++;
  endfunction

  // An event before the count is reached can only come from the timer.
  function void irq(int engine, int q);
    if (since_event[engine][q] >= mod_count[engine][q]) hit("queue", "irq_count");
    else if (mod_timer[engine][q] != 0) hit("queue", "irq_timer");
    since_event[engine][q] = 0;
  endfunction

  function void queue_drained(int consumed, int size);
    if (consumed >= size - 1) hit("queue", "cq_full");
  endfunction

  function void reset_seen(bit traffic);
    if (traffic) hit("reset", "mid_traffic");
    live_tags.delete();
    foreach (live_count[e]) live_count[e] = 0;
    foreach (comm_valid[e]) comm_valid[e].delete();
    foreach (counter_seen[e]) counter_seen[e].delete();
    foreach (unposted_data[e]) unposted_data[e].delete();
    foreach (since_event[e, q]) since_event[e][q] = 0;
  endfunction
endclass
