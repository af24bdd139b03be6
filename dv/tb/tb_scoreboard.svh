// Expected completions, results and packets

typedef class tb_host_mem;
typedef class tb_coll;

class tb_expect;
  int engine;
  longint unsigned tag;
  int ring;
  int cq;
  int sq_head;
  status_e allowed[$];
  int seq;
  int gen;
  bit gen_known;
  tb_coll coll;
  int rank;
  bit done;
  // This rank's result from another model than the collective's, where the test knows the
  // engine combines other data.
  chandle result_model;
  erm_cpl_t seen;
  longint unsigned post_cycle;
  longint unsigned done_cycle;

  function bit allows(status_e status);
    foreach (allowed[i]) if (allowed[i] == status) return 1'b1;
    return 1'b0;
  endfunction

  function string describe();
    return $sformatf("engine %0d tag %0h ring %0d", engine, tag, ring);
  endfunction
endclass

class tb_pkt_list;
  tb_packet items[$];
endclass

// One collective as posted on every member engine
class tb_coll;
  chandle model;
  int comm;
  int gen;
  int seq;
  int nranks;
  int length;
  bit barrier;
  int engines[$];
  longint unsigned src[$];
  longint unsigned dst[$];
  tb_region dst_region[$];
  tb_expect expects[$];
  erm_cmd_t cmds[$];
  int posted;
  int ranks_ok;
  bit checked;
  tb_pkt_list sent[longint unsigned];
  int retries[longint unsigned];
  int unsigned data_packets;

  // incarnation of the communicator on each member engine when it was posted there
  int incarnation[int];

  function int incarnation_on(int engine);
    return incarnation.exists(engine) ? incarnation[engine] : -1;
  endfunction

  static function longint unsigned pkt_key(int engine, int step, int chunk);
    return (longint'(engine) << 32) | (longint'(step) << 16) | longint'(chunk);
  endfunction
endclass

// the response of a DESTROY write, and the incarnation it ended
class tb_destroy_mark;
  longint unsigned cycle;
  int creations;
endclass

class tb_scoreboard;
  tb_cfg cfg;
  tb_host_mem mem[MAX_ENGINES];
  chandle model[MAX_ENGINES];
  tb_expect expects[longint unsigned];
  tb_coll colls[longint unsigned];
  tb_coll all_colls[$];

  // A key comes back when a communicator is created again with the generation it had, so
  // every collective of a key is kept, and a packet goes to the one of its engine's incarnation.
  tb_coll by_key[longint unsigned][$];
  tb_destroy_mark destroys[longint unsigned][$];
  int unsigned completions;
  int unsigned unknown_packets;
  bit allow_unknown_packets;
  bit check_packets = 1'b1;

  function new(tb_cfg cfg);
    this.cfg = cfg;
  endfunction

  static function longint unsigned coll_key(int comm, int gen, int seq);
    return (longint'(comm) << 24) | (longint'(gen) << 16) | longint'(seq);
  endfunction

  function void add_expect(tb_expect expect_item);
    if (expects.exists(expect_item.tag))
      tb_report::fail($sformatf("tag %0h used twice by the testbench", expect_item.tag));
    expect_item.post_cycle   = tb_cycle;
    expects[expect_item.tag] = expect_item;
  endfunction

  function void add_coll(tb_coll coll);
    longint unsigned key = coll_key(coll.comm, coll.gen, coll.seq);
    foreach (coll.expects[rank]) if (coll.expects[rank] != null) note_post(coll, rank);
    colls[key] = coll;
    by_key[key].push_back(coll);
    all_colls.push_back(coll);
  endfunction

  function void forget_engine(int engine);
    longint unsigned tags [$];
    longint unsigned marks[$];
    foreach (expects[tag]) if (expects[tag].engine == engine) tags.push_back(tag);
    foreach (tags[i]) expects.delete(tags[i]);
    foreach (destroys[key]) if (int'(key >> 16) == engine) marks.push_back(key);
    foreach (marks[i]) destroys.delete(marks[i]);
  endfunction

  function void forget_all();
    expects.delete();
    colls.delete();
    by_key.delete();
    destroys.delete();
    all_colls.delete();
  endfunction

  // incarnations

  static function longint unsigned engine_comm(int engine, int comm);
    return (longint'(engine) << 16) | longint'(comm);
  endfunction

  function void note_post(tb_coll coll, int rank);
    int e = coll.engines[rank];
    if (e >= 0 && e < MAX_ENGINES && model[e] != null)
      coll.incarnation[e] = erm_dpi_comm_creations(model[e], coll.comm);
  endfunction

  // Called once a DESTROY write has its response, before the model hears of the destroy.
  function void destroyed(int engine, int comm);
    tb_destroy_mark mark = new();
    if (model[engine] == null) return;
    mark.cycle = tb_cycle;
    mark.creations = erm_dpi_comm_creations(model[engine], comm);
    destroys[engine_comm(engine, comm)].push_back(mark);
  endfunction

  // The incarnation an engine runs at a cycle. An incarnation offers its last data packet
  // before its destroy takes effect, which is by the write's response, and the next one
  // offers its first only after its creating commit, which waits for that destroy.
  function int incarnation_at(int engine, int comm, longint unsigned cycle);
    longint unsigned key = engine_comm(engine, comm);
    if (engine < 0 || engine >= MAX_ENGINES || model[engine] == null) return -1;
    if (destroys.exists(key)) begin
      for (int i = 0; i < destroys[key].size(); i++) begin
        if (destroys[key][i].cycle >= cycle) return destroys[key][i].creations;
      end
    end
    return erm_dpi_comm_creations(model[engine], comm);
  endfunction

  // The collective of a key that an engine's packet belongs to. A key that only one
  // incarnation posted, or a packet of no posted incarnation, takes the latest collective.
  function tb_coll coll_of(longint unsigned key, int engine, int comm, longint unsigned cycle);
    int incarnation;
    tb_coll latest = colls.exists(key) ? colls[key] : null;
    if (!by_key.exists(key) || by_key[key].size() < 2) return latest;
    incarnation = incarnation_at(engine, comm, cycle);
    for (int i = by_key[key].size() - 1; i >= 0; i--) begin
      if (by_key[key][i].incarnation_on(engine) == incarnation) return by_key[key][i];
    end
    return latest;
  endfunction

  // completions
  function void completion(int engine, int cq, erm_cpl_t entry);
    tb_expect ex;
    completions++;
    if (!expects.exists(entry.user_tag)) begin
      tb_report::fail($sformatf(
                      "engine %0d queue %0d: completion with unknown tag %0h status %0d",
                      engine,
                      cq,
                      entry.user_tag,
                      entry.status
                      ));
      return;
    end
    ex = expects[entry.user_tag];
    if (ex.done) begin
      tb_report::fail($sformatf("%s completed twice", ex.describe()));
      return;
    end
    ex.done = 1'b1;
    ex.seen = entry;
    ex.done_cycle = tb_cycle;
    if (tb_cov::current != null) tb_cov::current.completed(ex, entry);
    if (ex.engine != engine || ex.cq != cq)
      tb_report::fail($sformatf("%s completed on engine %0d queue %0d", ex.describe(), engine, cq));
    if (!ex.allows(entry.status)) begin
      tb_report::fail($sformatf(
                      "%s: status %0d, expected %0d", ex.describe(), entry.status, ex.allowed[0]));
      return;
    end
    if (int'(entry.ring) != ex.ring || int'(entry.sq_head) != ex.sq_head)
      tb_report::fail($sformatf(
                      "%s: ring %0d sq_head %0d, expected ring %0d sq_head %0d",
                      ex.describe(),
                      entry.ring,
                      entry.sq_head,
                      ex.ring,
                      ex.sq_head
                      ));
    if (entry.status == ST_OK || ex.coll == null) begin
      if (int'(entry.seq) != ex.seq)
        tb_report::fail($sformatf("%s: seq %0d, expected %0d", ex.describe(), entry.seq, ex.seq));
      if (ex.gen_known && int'(entry.gen) != ex.gen)
        tb_report::fail($sformatf("%s: gen %0d, expected %0d", ex.describe(), entry.gen, ex.gen));
    end
    if (ex.coll != null && entry.status == ST_OK) begin
      check_result(ex.coll, ex.rank, ex.result_model);
      ex.coll.ranks_ok++;
      if (ex.coll.ranks_ok == ex.coll.nranks) check_packets_of(ex.coll);
    end
  endfunction

  function void check_result(tb_coll coll, int rank, chandle result_model = null);
    int e = coll.engines[rank];
    int bad = 0;
    int length;
    chandle result = result_model != null ? result_model : coll.model;
    if (coll.barrier || coll.length == 0) return;
    length = erm_dpi_coll_info(result, INFO_DST_BYTES);
    for (int offset = 0; offset < length; offset += LINE_BYTES) begin
      bit [1023:0] expected;
      line_t seen;
      line_t mask;
      int bytes = (length - offset) < LINE_BYTES ? length - offset : LINE_BYTES;
      erm_dpi_coll_result(result, offset, expected);
      seen = mem[e].read_span(coll.dst[rank] + longint'(offset));
      if (cfg.corrupt_result) begin
        seen[7:0] = ~seen[7:0];
        cfg.corrupt_result = 1'b0;
        tb_report::note($sformatf(
                        "fault injection: comm %0d seq %0d rank %0d result byte %0d inverted",
                        coll.comm,
                        coll.seq,
                        rank,
                        offset
                        ));
      end
      mask = tb_packet::keep_to_mask(keep_low(bytes));
      if ((seen & mask) != (line_t'(expected) & mask)) begin
        if (bad == 0) begin
          for (int b = 0; b < bytes; b++) begin
            if (seen[8*b+:8] != expected[8*b+:8]) begin
              tb_report::fail($sformatf(
                              "comm %0d seq %0d rank %0d: result byte %0d is %02h, expected %02h",
                              coll.comm,
                              coll.seq,
                              rank,
                              offset + b,
                              seen[8*b+:8],
                              expected[8*b+:8]
                              ));
              break;
            end
          end
        end
        bad++;
      end
    end
    if (bad > 1)
      tb_report::note(
          $sformatf(
          "comm %0d seq %0d rank %0d: %0d result lines differ", coll.comm, coll.seq, rank, bad));
  endfunction

  // packets seen at the ports
  function void tx_packet(tb_packet pkt);
    longint unsigned key;
    tb_coll coll;
    int owner;
    if (pkt.src >= MAX_ENGINES) return;
    key   = coll_key(int'(pkt.hdr.comm), int'(pkt.hdr.gen), int'(pkt.hdr.seq));

    // a retry belongs to the collective that sent the refused packet
    owner = pkt.hdr.pkt_type == PKT_RETRY && pkt.dst < MAX_ENGINES ? pkt.dst : pkt.src;
    coll  = coll_of(key, owner, int'(pkt.hdr.comm), pkt.offered_cycle);
    if (coll == null) begin
      unknown_packets++;
      if (!allow_unknown_packets)
        tb_report::fail(
            $sformatf(
            "engine %0d sent a packet of no posted collective: %s", pkt.src, hdr_string(pkt.hdr)));
      return;
    end
    if (tb_cov::current != null) tb_cov::current.tx_packet(pkt, coll);
    if (pkt.hdr.pkt_type == PKT_DATA) begin
      longint unsigned k = tb_coll::pkt_key(pkt.src, int'(pkt.hdr.step), int'(pkt.hdr.chunk));
      if (!coll.sent.exists(k)) coll.sent[k] = new();
      coll.sent[k].items.push_back(pkt);
      coll.data_packets++;
    end else if (pkt.hdr.pkt_type == PKT_RETRY) begin
      // a retry goes back to the sender of the refused packet
      longint unsigned k = tb_coll::pkt_key(pkt.dst, int'(pkt.hdr.step), int'(pkt.hdr.chunk));
      if (coll.retries.exists(k)) coll.retries[k]++;
      else coll.retries[k] = 1;
    end
  endfunction

  function void rx_packet(int engine, tb_packet pkt);
    longint unsigned key = coll_key(int'(pkt.hdr.comm), int'(pkt.hdr.gen), int'(pkt.hdr.seq));
    tb_coll coll = coll_of(key, engine, int'(pkt.hdr.comm), pkt.header_cycle);
    if (tb_cov::current != null) tb_cov::current.rx_packet(engine, pkt, coll);
  endfunction

  // every send of every rank against the model's schedule
  function void check_packets_of(tb_coll coll);
    int matched = 0;
    if (!check_packets || coll.checked) return;
    coll.checked = 1'b1;
    for (int rank = 0; rank < coll.nranks; rank++) begin
      int count = erm_dpi_coll_plan(coll.model, rank);
      int e = coll.engines[rank];
      for (int i = 0; i < count; i++) begin
        bit [143:0] hdr_bits;
        erm_hdr_t hdr;
        int outgoing, peer, slot, pair;
        longint unsigned k;
        tb_packet copies[$];
        int originals = 0;
        int allowed_resends = 0;
        erm_dpi_plan_pkt(coll.model, i, hdr_bits, outgoing, peer, slot, pair);
        hdr = hdr_bits;
        if (outgoing == 0) continue;
        k = tb_coll::pkt_key(e, int'(hdr.step), int'(hdr.chunk));
        if (coll.sent.exists(k)) copies = coll.sent[k].items;
        if (coll.retries.exists(k)) allowed_resends = coll.retries[k];
        foreach (copies[c]) begin
          if (!copies[c].hdr.flags[HDR_FLAG_RESEND]) originals++;
          check_one_packet(coll, i, hdr, copies[c], coll.engines[peer]);
        end
        if (originals != 1)
          tb_report::fail($sformatf(
                          "comm %0d seq %0d rank %0d: %0d sends of step %0d chunk %0d",
                          coll.comm,
                          coll.seq,
                          rank,
                          originals,
                          hdr.step,
                          hdr.chunk
                          ));
        if (copies.size() - originals > allowed_resends)
          tb_report::fail($sformatf(
                          "comm %0d seq %0d rank %0d: %0d resends of step %0d chunk %0d after %0d retries",
                          coll.comm,
                          coll.seq,
                          rank,
                          copies.size() - originals,
                          hdr.step,
                          hdr.chunk,
                          allowed_resends
                          ));
        matched += copies.size();
      end
    end
    if (matched != coll.data_packets)
      tb_report::fail($sformatf(
                      "comm %0d seq %0d: %0d data packets outside the schedule",
                      coll.comm,
                      coll.seq,
                      coll.data_packets - matched
                      ));
  endfunction

  function void check_one_packet(tb_coll coll, int index, erm_hdr_t hdr, tb_packet pkt,
                                 int peer_engine);
    erm_hdr_t seen = pkt.hdr;
    erm_hdr_t want = hdr;
    seen.flags[HDR_FLAG_RESEND] = 1'b0;
    seen.reason = '0;
    seen.reserved_rank = '0;
    seen.reserved_step = '0;
    seen.reserved_comm = '0;
    if (seen != want) begin
      tb_report::fail(
          $sformatf(
          "engine %0d header %s, expected %s", pkt.src, hdr_string(pkt.hdr), hdr_string(hdr)));
      return;
    end
    if (pkt.dst != peer_engine)
      tb_report::fail($sformatf(
                      "engine %0d sent step %0d chunk %0d to engine %0d, expected %0d",
                      pkt.src,
                      hdr.step,
                      hdr.chunk,
                      pkt.dst,
                      peer_engine
                      ));
    for (int beat = 0; beat < pkt.payload_beats(); beat++) begin
      bit [1023:0] expected;
      line_t mask = tb_packet::keep_to_mask(pkt.keep[beat+1]);
      erm_dpi_plan_payload(coll.model, index, beat * LINE_BYTES, expected);
      if ((pkt.data[beat+1] & mask) != (line_t'(expected) & mask)) begin
        tb_report::fail($sformatf(
                        "engine %0d step %0d chunk %0d: payload beat %0d differs from the model",
                        pkt.src,
                        hdr.step,
                        hdr.chunk,
                        beat
                        ));
        return;
      end
    end
  endfunction

  function int unsigned outstanding();
    int unsigned count = 0;
    foreach (expects[tag]) if (!expects[tag].done) count++;
    return count;
  endfunction

  function void report_outstanding();
    foreach (expects[tag]) begin
      if (!expects[tag].done)
        tb_report::note($sformatf("no completion for %s", expects[tag].describe()));
    end
  endfunction
endclass
