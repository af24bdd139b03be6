// Every rank but one, played from the reference model's schedule for that one rank
class tb_peer;
  tb_cfg cfg;
  tb_transport transport;
  chandle model;
  int rank;
  int dut;
  int count;
  int unsigned resend_delay = 100;

  // Nothing is released before hold_until, and receives of an early step go then without
  // waiting for their pair, as from a rank that runs ahead of the engine.
  longint unsigned hold_until;
  bit early_step[int];

  // A receive in release_on goes once the engine sent the packet it names (both as step_key),
  // whatever its own pair does.
  longint unsigned release_on[longint unsigned];

  // The peer answers an engine packet with a retry instead of taking it: every packet named in
  // refuse once, and every packet that arrives before refuse_until. A refusing rank holds its
  // receives of later steps until the resend is in, because it cannot go on without it.
  // A packet named in refuse also holds our own packet of the same pair until the retry has
  // gone, even at an early step. A rank refuses only a pair it has not posted, so by the stamp
  // rule its retry always comes before its data of that pair. Early step-0 sends of the
  // engine belong to no pair and are exempt.
  bit refuse[longint unsigned];
  longint unsigned refuse_until;
  int unsigned retry_delay;
  int unsigned retries_sent;
  tb_packet retries_out[$];
  tb_packet released_pkt[int];

  erm_hdr_t hdr[$];
  int outgoing[$];
  int slot[$];
  int pair[$];
  int partner[$];
  bit released[$];
  bit early_send[$];
  int seen[$];
  int refused[$];
  int accepted[$];
  int out_index[longint unsigned];
  int in_index[longint unsigned];

  int unsigned retries_seen;
  int unsigned aborts_seen;
  int unsigned bad_packets;

  function new(tb_cfg cfg, tb_transport transport);
    this.cfg = cfg;
    this.transport = transport;
  endfunction

  static function longint unsigned step_key(int step, int index);
    return (longint'(step) << 32) | longint'(index);
  endfunction

  function void setup(chandle model, int rank, int dut);
    int nranks = erm_dpi_coll_info(model, INFO_NRANKS);
    int hd_chunks = erm_dpi_coll_info(model, INFO_HD_CHUNKS);
    this.model = model;
    this.rank  = rank;
    this.dut   = dut;
    hdr.delete();
    outgoing.delete();
    slot.delete();
    pair.delete();
    partner.delete();
    released.delete();
    early_send.delete();
    seen.delete();
    refused.delete();
    accepted.delete();
    released_pkt.delete();
    retries_out.delete();
    out_index.delete();
    in_index.delete();
    count = erm_dpi_coll_plan(model, rank);
    for (int i = 0; i < count; i++) begin
      bit [143:0] bits;
      int out_flag, peer_rank, slot_index, pair_index;
      erm_dpi_plan_pkt(model, i, bits, out_flag, peer_rank, slot_index, pair_index);
      hdr.push_back(bits);
      outgoing.push_back(out_flag);
      slot.push_back(slot_index);
      pair.push_back(pair_index);
      partner.push_back(peer_rank);
      released.push_back(1'b0);
      early_send.push_back(out_flag != 0 && tb_cov::early_pair(
                           nranks, hd_chunks != 0, hd_chunks, rank, int'(hdr[i].step),
                           int'(hdr[i].chunk)));
      seen.push_back(0);
      refused.push_back(0);
      accepted.push_back(0);
      if (out_flag != 0) out_index[step_key(int'(hdr[i].step), pair_index)] = i;
      else in_index[step_key(int'(hdr[i].step), int'(hdr[i].chunk))] = i;
    end
  endfunction

  function bit plays(erm_hdr_t header);
    return model != null && count > 0 && header.comm == hdr[0].comm && header.gen == hdr[0].gen &&
        header.seq == hdr[0].seq;
  endfunction

  function tb_packet make_packet(int index, bit resend);
    tb_packet pkt = new();
    erm_hdr_t header = hdr[index];
    int bytes = int'(header.payload_bytes);
    header.flags[HDR_FLAG_RESEND] = resend;
    pkt.src = PEER_BASE + slot[index];
    pkt.set_header(header);
    for (int offset = 0; offset < bytes; offset += LINE_BYTES) begin
      bit [1023:0] line;
      erm_dpi_plan_payload(model, index, offset, line);
      pkt.add_payload(line, (bytes - offset) < LINE_BYTES ? bytes - offset : LINE_BYTES);
    end
    return pkt;
  endfunction

  // A receive of ours is released once the engine sent its half of the same pair.
  function bit ready_to_release(int index);
    longint unsigned same_pair = step_key(int'(hdr[index].step), pair[index]);
    int step = int'(hdr[index].step);
    longint unsigned own = step_key(step, int'(hdr[index].chunk));
    if (tb_cycle < hold_until) return 1'b0;
    for (int i = 0; i < count && retries_sent != 0; i++) begin
      if (outgoing[i] != 0 && refused[i] != 0 && accepted[i] == 0 && partner[i] == partner[index] &&
          int'(hdr[i].step) < step)
        return 1'b0;
    end
    if (out_index.exists(same_pair) && held_for_retry(out_index[same_pair])) return 1'b0;
    if (early_step.exists(step)) return 1'b1;
    if (release_on.exists(own)) return sent_once(release_on[own]);
    if (out_index.exists(same_pair)) return seen[out_index[same_pair]] != 0;
    if (hdr[index].step == STEP_POSTFOLD && out_index.exists(step_key(0, pair[index])))
      return seen[out_index[step_key(0, pair[index])]] != 0;
    return 1'b1;
  endfunction

  function bit held_for_retry(int send);
    longint unsigned key = step_key(int'(hdr[send].step), int'(hdr[send].chunk));
    return refuse.exists(key) && refused[send] == 0 && !early_send[send];
  endfunction

  function bit sent_once(longint unsigned key);
    for (int i = 0; i < count; i++) begin
      if (outgoing[i] != 0 && step_key(int'(hdr[i].step), int'(hdr[i].chunk)) == key)
        return seen[i] != 0;
    end
    return 1'b0;
  endfunction

  task run();
    forever begin
      @(posedge transport.tx_vif[0].clk);
      if (model == null) continue;
      for (int i = 0; i < count; i++) begin
        if (outgoing[i] != 0 || released[i] || !ready_to_release(i)) continue;
        released[i] = 1'b1;
        released_pkt[i] = make_packet(i, 1'b0);
        transport.inject(released_pkt[i], dut, cfg.transport_latency);
      end
    end
  endtask

  // the retry a refusing rank sends back on the connection the packet came in on
  function void send_retry(tb_packet pkt, int index);
    tb_packet retry = new();
    erm_hdr_t header = '0;
    header.pkt_type = PKT_RETRY;
    header.comm = pkt.hdr.comm;
    header.gen = pkt.hdr.gen;
    header.seq = pkt.hdr.seq;
    header.step = pkt.hdr.step;
    header.chunk = pkt.hdr.chunk;
    header.dtype = pkt.hdr.dtype;
    header.op = pkt.hdr.op;
    header.src_rank = rank_t'(partner[index]);
    retry.src = pkt.dst;
    retry.set_header(header);
    refused[index]++;
    retries_sent++;
    retries_out.push_back(retry);
    transport.inject(retry, dut, cfg.transport_latency + retry_delay);
  endfunction

  function void receive(tb_packet pkt);
    longint unsigned key;
    if (model == null) return;
    if (pkt.hdr.pkt_type == PKT_RETRY) begin
      retries_seen++;
      key = step_key(int'(pkt.hdr.step), int'(pkt.hdr.chunk));
      if (!in_index.exists(key)) begin
        tb_report::fail($sformatf("peer: retry for no packet of ours: %s", hdr_string(pkt.hdr)));
        return;
      end
      transport.inject(make_packet(in_index[key], 1'b1), dut, cfg.transport_latency + resend_delay);
      return;
    end
    if (pkt.hdr.pkt_type == PKT_ABORT) begin
      aborts_seen++;
      return;
    end
    check_data(pkt);
  endfunction

  function void check_data(tb_packet pkt);
    int index = -1;
    erm_hdr_t seen_hdr = pkt.hdr;
    for (int i = 0; i < count; i++) begin
      if (outgoing[i] != 0 && hdr[i].step == pkt.hdr.step && hdr[i].chunk == pkt.hdr.chunk) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      bad_packets++;
      tb_report::fail($sformatf(
                      "peer: engine sent a packet outside the schedule: %s", hdr_string(pkt.hdr)));
      return;
    end
    if (pkt.dst != PEER_BASE + slot[index])
      tb_report::fail($sformatf(
                      "peer: step %0d chunk %0d sent on slot %0d, expected %0d",
                      pkt.hdr.step,
                      pkt.hdr.chunk,
                      pkt.dst - PEER_BASE,
                      slot[index]
                      ));
    seen_hdr.flags[HDR_FLAG_RESEND] = 1'b0;
    if (seen_hdr != hdr[index])
      tb_report::fail($sformatf(
                      "peer: header %s, expected %s", hdr_string(pkt.hdr), hdr_string(hdr[index])));
    if (!pkt.same_payload(make_packet(index, 1'b0)))
      tb_report::fail(
          $sformatf(
          "peer: payload of step %0d chunk %0d differs from the model", pkt.hdr.step, pkt.hdr.chunk
          ));
    if (!pkt.hdr.flags[HDR_FLAG_RESEND]) begin
      seen[index]++;
      if (seen[index] > 1)
        tb_report::fail($sformatf("peer: step %0d chunk %0d sent twice", pkt.hdr.step, pkt.hdr.chunk
                        ));
    end
    if (tb_cycle < refuse_until ||
        (refused[index] == 0 && refuse.exists(step_key(int'(pkt.hdr.step), int'(pkt.hdr.chunk)))))
      send_retry(pkt, index);
    else accepted[index]++;
  endfunction

  function int unsigned unanswered_refusals();
    int unsigned missing = 0;
    for (int i = 0; i < count; i++) if (refused[i] != 0 && accepted[i] == 0) missing++;
    return missing;
  endfunction

  function int unsigned missing_sends();
    int unsigned missing = 0;
    for (int i = 0; i < count; i++) if (outgoing[i] != 0 && seen[i] == 0) missing++;
    return missing;
  endfunction
endclass
