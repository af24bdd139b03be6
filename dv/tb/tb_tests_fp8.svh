// FP8 sources with FP32 accumulation (+test=fp8_*)

// FP8 collectives: source values by element class, and buffers sized by the destination type
class tb_fp8;
  // the model's mode for an AI build that takes FP8 commands
  localparam int MODEL_AI_FP8 = 2;

  // element classes of the edge mix, shared by every rank of a collective
  localparam int KIND_MODERATE = 0;
  localparam int KIND_SUBNORMAL = 1;
  localparam int KIND_LARGE_POSITIVE = 2;
  localparam int KIND_LARGE_NEGATIVE = 3;
  localparam int KIND_SPECIAL = 4;
  localparam int KIND_INFINITE = 5;
  localparam int KIND_NEAR_MIN_NORMAL = 6;
  localparam int KIND_ANY_BITS = 7;

  // The model predicts UNSUPPORTED for FP8 until it is told the AI build takes FP8.
  static function void enable(tb_env env);
    for (int e = 0; e < MAX_ENGINES; e++) erm_dpi_engine_set_build(env.sw[e].model, MODEL_AI_FP8);
  endfunction

  static function bit is_fp8(dtype_e dtype);
    return dtype inside {DT_FP8_E4M3, DT_FP8_E5M2};
  endfunction

  static function bit [7:0] pack(bit e4m3, bit sign, int exponent, int fraction);
    if (e4m3) return {sign, 4'(exponent), 3'(fraction)};
    return {sign, 5'(exponent), 2'(fraction)};
  endfunction

  // mode 0 moderate values, 1 any bits, 2 the edge mix of kind
  static function bit [7:0] value(dtype_e dtype, int mode, int kind);
    bit e4m3 = dtype == DT_FP8_E4M3;
    bit sign = 1'($urandom);
    int bias = e4m3 ? 7 : 15;
    int fraction = e4m3 ? $urandom_range(7) : $urandom_range(3);
    bit [7:0] specials_e4m3[8] = '{8'h00, 8'h80, 8'h7F, 8'hFF, 8'h08, 8'h88, 8'h01, 8'h81};
    bit [7:0] specials_e5m2[10] = '{
        8'h00, 8'h80, 8'h7C, 8'hFC, 8'h7D, 8'hFE, 8'h7F, 8'h04, 8'h01, 8'h83
    };
    if (mode == 1) kind = KIND_ANY_BITS;
    else if (mode == 0) kind = KIND_MODERATE;
    case (kind)
      KIND_SUBNORMAL: return pack(e4m3, sign, 0, fraction);
      // 256 to 448 in E4M3 and 32,768 to 57,344 in E5M2, so two of them overflow on narrowing
      KIND_LARGE_POSITIVE, KIND_LARGE_NEGATIVE:
      return pack(e4m3, kind == KIND_LARGE_NEGATIVE, e4m3 ? 15 : 30,
                  e4m3 ? $urandom_range(6) : fraction);
      KIND_SPECIAL:
      return e4m3 ? specials_e4m3[$urandom_range(7)] : specials_e5m2[$urandom_range(9)];
      // E4M3 has no infinity and takes its largest values instead
      KIND_INFINITE:
      if ($urandom_range(1)) return e4m3 ? 8'h7E : 8'h7C;
      else return pack(e4m3, 1'b0, bias + $urandom_range(3), fraction);
      KIND_NEAR_MIN_NORMAL: return pack(e4m3, sign, $urandom_range(1, 2), fraction);
      KIND_ANY_BITS: return 8'($urandom);
      default: return pack(e4m3, sign, bias - 3 + $urandom_range(6), fraction);
    endcase
  endfunction

  // Source and destination each start offset bytes past a 4 KiB boundary, so offsets near
  // 4,096 split the first lines of both across a 4 KiB boundary.
  static function tb_coll prepare(tb_env env, tb_comm_cfg cc, dtype_e dtype, redop_e op,
                                  int length, bit narrow, int mode = 2, int src_offset = 0,
                                  int dst_offset = 0, bit in_place = 1'b0, bit ftz = 1'b0);
    int members = cc.peer_rank >= 0 ? 1 : cc.nranks;
    int dst_length;
    int kinds[];
    tb_coll coll = new();
    coll.comm = cc.comm;
    coll.nranks = cc.nranks;
    coll.length = length;
    coll.barrier = 1'b0;
    coll.model = erm_dpi_coll_new(
        cc.nranks,
        1024 << cc.chunk_code,
        cc.window,
        cc.hd_threshold,
        length,
        int'(dtype),
        int'(op),
        int'(ftz),
        0,
        cc.comm,
        0,
        0
    );
    erm_dpi_coll_set_narrow(coll.model, int'(narrow));
    dst_length = erm_dpi_coll_info(coll.model, INFO_DST_BYTES);

    kinds = new[length];
    foreach (kinds[i]) kinds[i] = $urandom_range(7);
    for (int rank = 0; rank < cc.nranks; rank++) begin
      for (int offset = 0; offset < length; offset += LINE_BYTES) begin
        bit [1023:0] line = '0;
        int bytes = (length - offset) < LINE_BYTES ? length - offset : LINE_BYTES;
        for (int b = 0; b < bytes; b++) line[8*b+:8] = value(dtype, mode, kinds[offset+b]);
        erm_dpi_coll_put(coll.model, rank, offset, line, bytes);
      end
      coll.engines.push_back(
          cc.peer_rank >= 0 ? (rank == cc.peer_rank ? cc.engines[0] : -1) : cc.engines[rank]);
      coll.src.push_back(0);
      coll.dst.push_back(0);
      coll.dst_region.push_back(null);
      coll.expects.push_back(null);
      coll.cmds.push_back('0);
    end

    for (int member = 0; member < members; member++) begin
      int rank = cc.peer_rank >= 0 ? cc.peer_rank : member;
      int e = coll.engines[rank];
      int src_bytes = in_place && dst_length > length ? dst_length : length;
      erm_cmd_t cmd = env.sw[e].make_cmd(OPC_ALLREDUCE, cc.comm, cc.cq);
      cmd.dtype = dtype;
      cmd.op = op;
      cmd.ftz = ftz;
      cmd.reserved_flags[0] = narrow;
      cmd.length = len_t'(length);
      coll.src[rank] = env.sw[e].alloc(src_offset + src_bytes + 256, 4096) + longint'(src_offset);
      coll.dst[rank] = in_place ? coll.src[rank] :
          env.sw[e].alloc(dst_offset + dst_length + 256, 4096) + longint'(dst_offset);
      for (int offset = 0; offset < length; offset += LINE_BYTES) begin
        bit [1023:0] line;
        erm_dpi_coll_input(coll.model, rank, offset, line);
        env.mem[e].write_span(coll.src[rank] + longint'(offset), line,
                              (length - offset) < LINE_BYTES ? length - offset : LINE_BYTES);
      end
      cmd.src_addr = coll.src[rank];
      cmd.dst_addr = coll.dst[rank];
      coll.dst_region[rank] = env.mem[e].add_region(coll.dst[rank], dst_length, cmd.user_tag, 1'b0);
      coll.cmds[rank] = cmd;
    end
    env.cov.prepared(coll, int'(dtype), int'(op), ftz, mode, length, 1024 << cc.chunk_code,
                     src_offset, dst_offset, in_place, 1'b0);
    return coll;
  endfunction

  // the expectations of the members that run on engines
  static function void posted_expects(tb_coll coll, ref tb_expect list[$]);
    foreach (coll.expects[rank]) if (coll.expects[rank] != null) list.push_back(coll.expects[rank]);
  endfunction
endclass

class tb_tests_fp8;
  tb_env env;
  tb_cfg cfg;

  dtype_e types[2] = '{DT_FP8_E4M3, DT_FP8_E5M2};

  function new(tb_env env);
    this.env = env;
    this.cfg = env.cfg;
  endfunction

  static function bit owns(string name);
    return name.len() > 4 && name.substr(0, 3) == "fp8_";
  endfunction

  static task run_named(tb_env env, string name);
    tb_tests_fp8 tests = new(env);
    tests.run(name);
  endtask

  task run(string name);
    case (name)
      "fp8_p1", "fp8_p2", "fp8_p3", "fp8_p5", "fp8_p7", "fp8_p8": pn(name.substr(5, 5).atoi());
      "fp8_peer_p9": peer(9);
      "fp8_peer_p17": peer(17);
      "fp8_hd_p3": hd(3);
      "fp8_hd_p5": hd(5);
      "fp8_peer_hd_p9": peer_hd(9);
      "fp8_mixed": mixed();
      "fp8_unaligned": unaligned();
      "fp8_short": short_vectors();
      "fp8_mismatch": mismatch();
      "fp8_in_place": in_place();
      "fp8_checks": checks();
      "fp8_hpc_reject": hpc_reject();
      default: tb_report::fail({"unknown test ", name});
    endcase
  endtask

  function bit need(int engines, bit ai_build = 1'b1);
    if (env.n < engines) begin
      tb_report::fail($sformatf("test needs +engines=%0d", engines));
      return 1'b0;
    end
    if (cfg.ai_build != ai_build) begin
      tb_report::fail({"test needs the ", ai_build ? "AI" : "HPC", " build"});
      return 1'b0;
    end
    return 1'b1;
  endfunction

  task start();
    env.reset();
    env.bring_up();
    if (cfg.ai_build) tb_fp8::enable(env);
  endtask

  task post(tb_comm_cfg cc, tb_coll coll);
    int members = cc.peer_rank >= 0 ? 1 : cc.nranks;
    for (int member = 0; member < members; member++) env.post_member(cc, coll, member);
    if (cc.peer_rank >= 0) env.peer.setup(coll.model, cc.peer_rank, 0);
  endtask

  task finish(tb_comm_cfg cc, tb_coll coll, int unsigned limit);
    tb_expect list[$];
    tb_fp8::posted_expects(coll, list);
    env.wait_expects(list, limit);
    if (cc.peer_rank >= 0 && env.peer.missing_sends() != 0)
      tb_report::fail($sformatf(
                      "comm %0d: %0d sends of rank %0d never seen",
                      cc.comm,
                      env.peer.missing_sends(),
                      cc.peer_rank
                      ));
    // the peer stops with the model it plays from
    if (cc.peer_rank >= 0) env.peer.model = null;
    erm_dpi_coll_free(coll.model);
    coll.model = null;
  endtask

  task allreduce(tb_comm_cfg cc, dtype_e dtype, bit narrow, int length, redop_e op = OP_SUM,
                 int mode = 2, int src_offset = 0, int dst_offset = 0, bit in_place = 1'b0,
                 int unsigned limit = 200000, bit ftz = 1'b0);
    tb_coll coll = tb_fp8::prepare(env, cc, dtype, op, length, narrow, mode, src_offset, dst_offset,
                                   in_place, ftz);
    post(cc, coll);
    finish(cc, coll, limit);
  endtask

  // both source types into both destination types
  task every_format(tb_comm_cfg cc, int length, int src_offset = 0, int dst_offset = 0);
    foreach (types[t]) begin
      for (int narrow = 0; narrow < 2; narrow++)
        allreduce(cc, types[t], narrow[0], length, OP_SUM, 2, src_offset, dst_offset);
    end
  endtask

  // Recursive doubling on four chunks with a partial last one, then halving-doubling on the
  // whole chunks and doubling on a partial trailing chunk. The threshold counts FP32 bytes,
  // so 600 source bytes are above it.
  task pn(int nranks);
    tb_comm_cfg rd_comm;
    tb_comm_cfg hd_comm;
    int pow2;
    if (!need(nranks)) return;
    start();
    rd_comm = env.make_comm(1, nranks);
    env.create_comm(rd_comm);
    every_format(rd_comm, 3 * 256 + 77);
    allreduce(rd_comm, nranks[0] ? DT_FP8_E4M3 : DT_FP8_E5M2, 1'b1, 500, OP_MAX, 1);
    if (nranks == 1) begin
      every_format(rd_comm, 40);
      return;
    end

    hd_comm = env.make_comm(2, nranks, nranks / 2);
    pow2 = hd_comm.pow2_floor();
    hd_comm.hd_threshold = 2048;
    hd_comm.window = 8;
    env.create_comm(hd_comm);
    every_format(hd_comm, 2 * pow2 * 256 + 36);
    allreduce(hd_comm, DT_FP8_E5M2, 1'b1, 600, OP_MIN, 1);
  endtask

  // the even and odd fold ranks and the last survivor, with the model as every other rank
  task peer(int nranks);
    int ranks[3] = '{0, 1, nranks - 1};
    int pow2 = nranks >= 16 ? 16 : 8;
    if (!need(1)) return;
    start();
    env.sb.check_packets = 1'b0;
    foreach (ranks[i]) begin
      tb_comm_cfg rd_comm = new();
      tb_comm_cfg hd_comm = new();
      rd_comm.comm = 20 + i;
      rd_comm.nranks = nranks;
      rd_comm.peer_rank = ranks[i];
      rd_comm.engines.push_back(0);
      env.create_comm(rd_comm);
      allreduce(rd_comm, types[i % 2], i[0], 700);

      hd_comm.comm = 30 + i;
      hd_comm.nranks = nranks;
      hd_comm.peer_rank = ranks[i];
      hd_comm.engines.push_back(0);
      hd_comm.hd_threshold = 0;
      hd_comm.window = pow2;
      env.create_comm(hd_comm);
      every_format(hd_comm, ((pow2 + 3) * 1024 + 100) / 4);
    end
  endtask

  // Halving-doubling with a fold on 1 KiB chunks, the last chunk partial. The fold survivor
  // sends the post-fold from its scratch copy, so nothing is read back from a narrowed
  // destination. E5M2 puts a 4 KiB boundary into the first chunk's source and destination,
  // E4M3 into those of the partial last chunk. The last two add MIN and MAX, flush to zero
  // and one type each.
  task hd(int nranks);
    tb_comm_cfg cc;
    int length;
    int last;
    if (!need(nranks)) return;
    start();
    cc = env.make_comm(1, nranks);
    cc.hd_threshold = 0;
    cc.window = 8;
    env.create_comm(cc);
    length = (2 * cc.pow2_floor() * 1024 - 200) / 4;
    last = (length - 1) / 256 * 256;
    foreach (types[t]) begin
      for (int narrow = 0; narrow < 2; narrow++) begin
        int split = t == 0 ? last + 50 : 50;
        int dst_split = narrow ? split - 10 : 4 * split + 100;
        allreduce(cc, types[t], narrow[0], length, OP_SUM, 2, 4096 - split,
                  (4096 - dst_split % 4096) % 4096, 1'b0, 60000);
      end
    end
    allreduce(cc, DT_FP8_E5M2, 1'b0, length, OP_MIN, 1, 3, 4096 - 5, 1'b0, 60000, 1'b1);
    allreduce(cc, DT_FP8_E4M3, 1'b1, length, OP_MAX, 1, 4096 - 5, 3, 1'b0, 60000, 1'b1);
  endtask

  // The fold pair and the last rank of p = 9 in turn, the model playing every other rank, on
  // halving-doubling chunks with buffers across 4 KiB, each rank with every type and
  // destination type and one of SUM, MIN and MAX.
  task peer_hd(int nranks);
    int ranks[3] = '{0, 1, nranks - 1};
    int length = (8 * 1024 - 100) / 4;
    if (!need(1)) return;
    start();
    env.sb.check_packets = 1'b0;
    foreach (ranks[i]) begin
      tb_comm_cfg cc = new();
      cc.comm = 40 + i;
      cc.nranks = nranks;
      cc.peer_rank = ranks[i];
      cc.engines.push_back(0);
      cc.hd_threshold = 0;
      cc.window = 8;
      env.create_comm(cc);
      foreach (types[t]) begin
        for (int narrow = 0; narrow < 2; narrow++)
          allreduce(cc, types[t], narrow[0], length, redop_e'((i + t + narrow) % 3), 2,
                    4096 - 60 + 20 * t, 4096 - 30 - 40 * narrow, 1'b0, 60000, 1'(i));
      end
    end
  endtask

  // FP8 collectives of both types and destination types in flight together with FP32, FP16
  // and BF16 ones on the same ranks, so each line of the DMA paths must take its own
  // context's conversion.
  task mixed();
    dtype_e dtypes[8] = '{
        DT_FP8_E4M3, DT_FP32, DT_FP8_E5M2, DT_BF16, DT_FP8_E5M2, DT_FP16, DT_FP8_E4M3, DT_FP32
    };
    bit narrow[8] = '{1'b1, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0};
    tb_comm_cfg cc;
    tb_coll colls[$];
    tb_expect list[$];
    if (!need(3)) return;
    start();
    cc = env.make_comm(1, 3);
    cc.hd_threshold = 4096;
    env.create_comm(cc);
    foreach (dtypes[k]) begin
      tb_coll coll;
      int length = 700 + 333 * k;
      if (tb_fp8::is_fp8(dtypes[k]))
        coll = tb_fp8::prepare(env, cc, dtypes[k], OP_SUM, length, narrow[k], 2, 5 * k, 77 - k);
      else
        coll = env.prepare_coll(cc, OPC_ALLREDUCE, dtypes[k], OP_SUM, length / 4 * 4, 1'b0, 5 * k,
                                77 - k, 1'b0, 2);
      colls.push_back(coll);
    end
    // every rank posts all of them, ranks in turn
    for (int member = 0; member < cc.nranks; member++)
      foreach (colls[k]) env.post_member(cc, colls[k], member);
    foreach (colls[k]) tb_fp8::posted_expects(colls[k], list);
    env.wait_expects(list, 150000);
    foreach (colls[k]) begin
      erm_dpi_coll_free(colls[k].model);
      colls[k].model = null;
    end
  endtask

  // Offsets inside a line and just short of 4 KiB, chunks of 1 to 4 KiB and partial last
  // chunks. 1,000 E4M3 bytes on 1 KiB chunks are three full chunks and one of 928 wire bytes.
  task unaligned();
    int sizes[3] = '{2, 3, 3};
    if (!need(3)) return;
    start();
    foreach (sizes[code]) begin
      tb_comm_cfg cc = env.make_comm(1 + code, sizes[code]);
      cc.chunk_code = code;
      cc.window = 4;
      env.create_comm(cc);
      every_format(cc, 1000, $urandom_range(1, 127), $urandom_range(1, 127));
      allreduce(cc, DT_FP8_E4M3, 1'b1, 4100 + code, OP_SUM, 2, 4096 - 37, 4096 - 77);
      allreduce(cc, DT_FP8_E5M2, 1'b0, 4100 + code, OP_SUM, 2, 4096 - 77, 4096 - 37);
      allreduce(cc, DT_FP8_E4M3, 1'b0, (1024 << code) / 4 + 1, OP_SUM, 2, 4096 - 1, 3);
    end
  endtask

  // vectors of a few elements, next to barriers
  task short_vectors();
    int sizes[2] = '{2, 3};
    int lengths[3] = '{1, 3, 31};
    if (!need(3)) return;
    start();
    foreach (sizes[i]) begin
      tb_comm_cfg cc = env.make_comm(1 + i, sizes[i]);
      env.create_comm(cc);
      foreach (lengths[k]) begin
        tb_coll barrier_coll;
        foreach (types[t]) allreduce(cc, types[t], k[0] ^ t[0], lengths[k], OP_SUM, 2, k, 0);
        env.start_coll(cc, OPC_BARRIER, DT_FP32, OP_SUM, 0, 1'b0, 0, 0, 1'b0, 0, barrier_coll);
        env.wait_expects(barrier_coll.expects, 50000);
      end
    end
  endtask

  // Ranks that disagree on the destination type each receive a partner's chunk with the other
  // flag, so every rank ends with MISMATCH. Then the communicator runs on.
  task mismatch();
    tb_comm_cfg comms[2];
    if (!need(4)) return;
    start();
    for (int e = 0; e < 4; e++) env.sw[e].reg_write(REG_WATCHDOG_LIMIT, 32'd50000);
    comms[0] = env.make_comm(1, 2);
    comms[1] = env.make_comm(2, 4);
    foreach (comms[c]) begin
      env.create_comm(comms[c]);
      foreach (types[t]) begin
        tb_coll coll = tb_fp8::prepare(env, comms[c], types[t], OP_SUM, 256, 1'b1);
        for (int rank = 1; rank < comms[c].nranks; rank += 2) widen_destination(coll, rank);
        for (int rank = 0; rank < comms[c].nranks; rank++) begin
          env.post_member(comms[c], coll, rank);
          coll.expects[rank].allowed = '{ST_MISMATCH};
        end
        finish(comms[c], coll, 100000);
      end
      // abort packets may still be on their way out
      repeat (2000) @(posedge env.ctl.clk);
      for (int rank = 0; rank < comms[c].nranks; rank++) env.check_idle(comms[c].engines[rank]);
      allreduce(comms[c], DT_FP8_E4M3, 1'b1, 256);
      allreduce(comms[c], DT_FP8_E5M2, 1'b0, 256);
    end
  endtask

  // one rank of a narrowed collective asks for FP32, in a buffer of its own
  function void widen_destination(tb_coll coll, int rank);
    int e = coll.engines[rank];
    int bytes = 4 * coll.length;
    coll.cmds[rank].reserved_flags[0] = 1'b0;
    coll.dst[rank] = env.sw[e].alloc(bytes + 256, 128);
    coll.cmds[rank].dst_addr = coll.dst[rank];
    env.mem[e].remove_region(coll.dst_region[rank]);
    coll.dst_region[rank] = env.mem[e].add_region(coll.dst[rank], bytes,
                                                  coll.cmds[rank].user_tag, 1'b0);
  endfunction

  // In place needs equal element sizes, so only a narrowed destination may be the source.
  task in_place();
    tb_comm_cfg pair;
    tb_comm_cfg trio;
    if (!need(3)) return;
    start();
    pair = env.make_comm(1, 2);
    pair.chunk_code = 1;
    env.create_comm(pair);
    foreach (types[t]) begin
      tb_coll coll = tb_fp8::prepare(env, pair, types[t], OP_SUM, 300, 1'b0, 2, 0, 0, 1'b1);
      post(pair, coll);
      foreach (coll.expects[rank])
        if (coll.expects[rank].allowed[0] != ST_BAD_COMMAND)
          tb_report::fail("testbench: the model admits an FP8 command in place into FP32");
      finish(pair, coll, 20000);
    end
    foreach (types[t]) begin
      allreduce(pair, types[t], 1'b1, 300, OP_SUM, 2, 0, 0, 1'b1);
      allreduce(pair, types[t], 1'b1, 3000, OP_SUM, 2, 5, 0, 1'b1);
    end

    // halving-doubling with a fold reads the destination back for post-fold sends
    trio = env.make_comm(2, 3);
    trio.hd_threshold = 0;
    trio.window = 4;
    env.create_comm(trio);
    foreach (types[t]) allreduce(trio, types[t], 1'b1, 5 * 256 + 40, OP_SUM, 2, 9, 0, 1'b1);
  endtask

  // admission checks that count FP8 vectors in FP32 bytes, and their order
  task checks();
    tb_comm_cfg cc;
    if (!need(2)) return;
    start();
    cc = env.make_comm(1, 2);
    env.create_comm(cc);
    for (int e = 0; e < 2; e++) begin
      foreach (types[t]) begin
        post_raw(e, types[t], OP_BAND, 64, cc.comm, 1'b1, 1'b0, ST_UNSUPPORTED);
        post_raw(e, types[t], OP_MINLOC, 64, 900, 1'b0, 1'b1, ST_UNSUPPORTED);
        // 16 MiB + 1 source bytes are 65,537 chunks of 1 KiB on the wire
        post_raw(e, types[t], OP_SUM, (16 << 20) + 1, cc.comm, 1'b1, 1'b0, ST_BAD_COMMAND);
        post_raw(e, types[t], OP_SUM, (256 << 20) + 1, 900, 1'b0, 1'b0, ST_BAD_COMMAND);
        post_raw(e, types[t], OP_SUM, 0, cc.comm, 1'b1, 1'b0, ST_BAD_COMMAND);
        post_raw(e, types[t], OP_MIN, 64, 900, 1'b0, 1'b1, ST_BAD_COMMAND);
        post_raw(e, types[t], OP_MAX, 64, 900, 1'b1, 1'b1, ST_INVALID_COMM);
      end
    end
    env.wait_all(20000);
    every_format(cc, 64);
  endtask

  // a command that completes at once, with the model's status checked as well
  task post_raw(int e, dtype_e dtype, redop_e op, int length, int comm, bit narrow,
                bit in_place, status_e status);
    tb_expect ex;
    erm_cmd_t cmd = env.sw[e].make_cmd(OPC_ALLREDUCE, comm, 0);
    cmd.dtype = dtype;
    cmd.op = op;
    cmd.reserved_flags[0] = narrow;
    cmd.length = len_t'(length);
    cmd.src_addr = 64'h0000_0B00_0000_1000;
    cmd.dst_addr = in_place ? cmd.src_addr : cmd.src_addr + 64'h10_0000;
    env.sw[e].post(0, cmd, ex);
    if (ex.allowed[0] != status)
      tb_report::fail($sformatf(
                      "testbench: the model gives status %0d for dtype %0d op %0d length %0d, the specification %0d",
                      ex.allowed[0],
                      dtype,
                      op,
                      length,
                      status
                      ));
  endtask

  // The HPC build has no FP8, and that check comes before every other.
  task hpc_reject();
    tb_comm_cfg cc;
    if (!need(2, 1'b0)) return;
    start();
    cc = env.make_comm(1, 2);
    env.create_comm(cc);
    for (int e = 0; e < 2; e++) begin
      foreach (types[t]) begin
        for (int op = 0; op <= 3; op++)
          post_raw(e, types[t], redop_e'(op), 256, cc.comm, op[0], 1'b0, ST_UNSUPPORTED);
        post_raw(e, types[t], OP_SUM, 128, cc.comm, 1'b0, 1'b1, ST_UNSUPPORTED);
        post_raw(e, types[t], OP_SUM, 0, cc.comm, 1'b1, 1'b0, ST_UNSUPPORTED);
        post_raw(e, types[t], OP_SUM, (256 << 20) + 1, cc.comm, 1'b0, 1'b0, ST_UNSUPPORTED);
        post_raw(e, types[t], OP_MAX, 64, 900, 1'b1, 1'b0, ST_UNSUPPORTED);
      end
    end
    env.wait_all(20000);
    env.allreduce(cc, 1024);
  endtask
endclass
