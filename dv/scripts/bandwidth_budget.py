#!/usr/bin/env python3
"""Cycle model of one rank in the bandwidth test, for the budget in the architecture document."""

import argparse
import heapq
import itertools
import random

LINES = 128
BLOCK_LINES = 8
CHUNK_BLOCKS = LINES // BLOCK_LINES
SEGMENTS = 8
SLOTS = 4

# what the tree does today
BASE = dict(
    read_latency=400,
    transport=100,
    write_latency=16,
    rob_shared=120,
    rob_half=60,
    read_ids=32,
    burst=16,
    ar_credit=64,
    ar_rate=9 / 8,
    r_rate=1.0,
    head_start=None,
    order="request",
    lead_max=8,
    payload_share=None,
    oldest_first=False,
    starts=(0, 3, 6, 11),
    admit=3,
    load_issue=1,
    send_depth=8,
    early_release=3,
    seed=1,
    pool_lines=512,
    release=4,
    offer=3,
    builder=2,
    combine=3,
    alu=9,
    store=8,
    pair_done=2,
    free=3,
    wb_start=3,
    wb_tail=26,

    # fitted to the tree rather than derived
    r_rate_host=0.8,
    load_rate=0.7,
    port_b_rate=0.93,
    lag_low=0,
    lag_high=400,
)


class Request:
    def __init__(self, kind, seg, index, key):
        self.kind, self.seg, self.index, self.key = kind, seg, index, key
        self.granted = None
        self.issued = 0
        self.arrived = 0
        self.written = 0
        self.sent = 0
        self.blocks = CHUNK_BLOCKS
        self.held = 0
        self.whole = None
        self.done = None
        self.on_done = None


class Send:
    def __init__(self, seg, name, host, order):
        self.seg, self.name, self.host, self.order = seg, name, host, order
        self.request = None
        self.released = None
        self.read = 0
        self.start = None
        self.end = None
        self.resend = False
        self.on_end = []


class Segment:
    def __init__(self, index):
        self.index = index
        self.slot = index % SLOTS
        self.start = None
        self.loads = [None] * 4
        self.load_done = None
        self.h0 = [None] * 4
        self.h0_arrival = [None] * 4
        self.pooled = [False] * 4
        self.h1 = [None] * 2
        self.g1 = [None] * 2
        self.pending_wb = 0
        self.g2_left = 4
        self.freed = None


class Model:
    def __init__(self, params):
        self.p = dict(BASE)
        self.p.update(params)
        self.t = 0
        self.events = []
        self.counter = itertools.count()
        self.segments = [Segment(i) for i in range(SEGMENTS)]
        self.order = itertools.count()
        self.load_intake = []
        self.payload_intake = []
        self.class_blocks = {"load": 0, "pay": 0}
        self.free_blocks = self.p["rob_shared"]
        self.turn = "load"
        self.lead = 0
        self.ar_queue = []
        self.ar_credit = self.p["ar_credit"]
        self.in_flight = []
        self.r_credit = 0.0
        self.load_queue = []
        self.load_credit = 0.0
        self.host_queue = []
        self.local_queue = []
        self.payload_queue = 0
        self.fetch_credit = 0.0
        self.packet = None
        self.packet_beats = 0
        self.write_free = 0
        self.first_beat = None
        self.last_beat = None
        self.payload_beats = 0
        self.classes = dict(payload=0, resend=0, header=0, no_send=0, host_wait=0, scratch_wait=0)
        self.running = dict(self.classes)
        self.rob_accesses = 0
        self.release_queue = []
        self.rx_free = 0
        self.pool_lines = 0
        self.pool_peak = 0
        self.refused = 0
        self.random = random.Random(self.p["seed"])

    # event queue
    def at(self, when, action):
        heapq.heappush(self.events, (max(when, self.t + 1), next(self.counter), action))

    # segment start: four loads and the four early step-0 sends
    def start_segment(self, seg):
        seg.start = self.t
        for j in range(4):
            load = Request("load", seg, j, self.read_key("load", seg, j))
            load.on_done = lambda s=seg, j=j: self.load_finished(s, j)
            seg.loads[j] = load
            self.at(self.t + self.p["load_issue"] + j, lambda r=load: self.intake_load(r))
        for j in range(4):
            send = Send(seg, "h0", True, next(self.order))
            request = Request("pay", seg, j, self.read_key("pay", seg, j))
            send.request = request
            send.on_end.append(lambda snd, s=seg, j=j: self.partner_h0(s, j, snd))
            self.at(self.t + self.p["early_release"], lambda snd=send: self.release(snd))

    def intake_load(self, load):
        self.load_intake.append(load)
        self.load_intake.sort(key=lambda r: r.key)

    def read_key(self, kind, seg, index):
        order = self.p["order"]
        if order in ("request", "in_step"):
            return (0, seg.index, index)
        if order == "segment":
            return (seg.index, 0 if kind == "load" else 1, index)
        if order == "loads_first":
            return (0 if kind == "load" else 1, seg.index, index)
        if order == "deadline":
            # a load is due when the partner's step-0 chunk for its block lands, which is when
            # our own payload of the same index leaves
            return (seg.index, index, 0 if kind == "load" else 1)
        raise ValueError(order)

    # The match pipeline releases sends in one queue, so a host send that finds the host queue
    # full holds back the local sends behind it.
    def release(self, send):
        send.order = next(self.order)
        self.release_queue.append(send)

    def enter_builder(self):
        if not self.release_queue:
            return
        send = self.release_queue[0]
        queue = self.host_queue if send.host else self.local_queue
        if len(queue) >= self.p["send_depth"]:
            return
        self.release_queue.pop(0)
        send.released = self.t
        queue.append(send)
        if send.host:
            self.payload_intake.append(send.request)

    # halving step 0: the partner's early send of our kept block j lands as ours leaves
    def partner_h0(self, seg, j, send):
        start, end = self.arrive(send)
        self.at(start, lambda: self.h0_land(seg, j, start, end))

    # A chunk that lands before its receive is posted waits in the pool. With the quota full it
    # is refused, and the partner resends it from host memory after the retry comes back.
    def h0_land(self, seg, j, start, end):
        load = seg.loads[j]
        posted = load.done is not None and load.done + self.p["combine"] <= self.t
        if not posted:
            if self.pool_lines + LINES > self.p["pool_lines"]:
                self.refused += 1
                self.at(end + self.p["transport"], lambda: self.resend(seg, j))
                return
            self.pool_lines += LINES
            self.pool_peak = max(self.pool_peak, self.pool_lines)
            seg.pooled[j] = True
        seg.h0_arrival[j] = (start, end)
        self.at(end, lambda: self.h0_check(seg, j))

    def resend(self, seg, j):
        send = Send(seg, "resend", True, 0)
        send.resend = True
        send.request = Request("pay", seg, j, self.read_key("pay", seg, j))
        send.on_end.append(lambda snd: self.partner_h0(seg, j, snd))
        self.release(send)

    # The partner's mirror packet leaves when ours does. The transport forwards a packet once its
    # last beat is in, and RX takes one packet at a time.
    def arrive(self, send):
        lag = self.random.randint(self.p["lag_low"], self.p["lag_high"])
        ready = send.end + self.p["transport"] + lag
        start = max(ready, self.rx_free)
        self.rx_free = start + LINES + 1
        return start + 1, start + LINES + 1

    def load_finished(self, seg, j):
        seg.loads[j].done = self.t
        if all(l.done is not None for l in seg.loads):
            seg.load_done = self.t
        self.h0_check(seg, j)

    def h0_check(self, seg, j):
        arrivals = seg.h0_arrival
        if seg.loads[j].done is None or arrivals[j] is None or seg.h0[j] is not None:
            return
        if arrivals[j][1] > self.t:
            return
        posted = seg.loads[j].done + self.p["combine"]
        start, end = arrivals[j]
        if posted <= start:
            done = end + self.p["combine"]
        else:
            pooled = min(LINES, posted - start)
            done = max(end, posted + pooled) + self.p["combine"]
        seg.h0[j] = done
        if seg.pooled[j]:
            self.at(done, self.pool_free)
        self.at(done, lambda: self.h1_check(seg))

    def pool_free(self):
        self.pool_lines -= LINES

    # halving step 1: pair i sends block i + 2 and combines into block i
    def h1_check(self, seg):
        for i in range(2):
            if seg.h1[i] is not None:
                continue
            if seg.h0[i] is None or seg.h0[i + 2] is None:
                continue
            if self.t < max(seg.h0[i], seg.h0[i + 2]):
                continue
            seg.h1[i] = "open"
            self.post(seg, "h1", lambda snd, s=seg, i=i: self.h1_sent(s, i, snd))

    def post(self, seg, name, on_end):
        send = Send(seg, name, False, 0)
        send.on_end.append(on_end)
        self.at(self.t + self.p["admit"] + self.p["release"], lambda: self.release(send))

    def h1_sent(self, seg, i, send):
        done = self.arrive(send)[1] + self.p["pair_done"]
        self.at(done, lambda: self.h1_done(seg, i))

    def h1_done(self, seg, i):
        seg.h1[i] = self.t
        if all(isinstance(x, int) for x in seg.h1):
            self.post(seg, "h2", lambda snd: self.h2_sent(seg, snd))

    def h2_sent(self, seg, send):
        done = self.arrive(send)[1] + self.p["alu"]
        self.at(done, lambda: self.h2_done(seg))

    def h2_done(self, seg):
        self.write_back(seg)
        self.post(seg, "g0", lambda snd: self.stored(seg, snd, self.g0_done))

    def stored(self, seg, send, then):
        done = self.arrive(send)[1] + self.p["store"]
        self.at(done, lambda: then(seg))

    def g0_done(self, seg):
        self.write_back(seg)
        for i in range(2):
            self.post(seg, "g1", lambda snd, i=i: self.stored(seg, snd, lambda s, i=i: self.g1_done(s, i)))

    def g1_done(self, seg, i):
        self.write_back(seg)
        for _ in range(2):
            self.post(seg, "g2", lambda snd: self.g2_sent(seg, snd))

    # the last allgather step writes each beat to the destination as it lands
    def g2_sent(self, seg, send):
        start, end = self.arrive(send)
        end = max(end, self.write_free + LINES)
        self.write_free = end
        self.at(end + self.p["write_latency"] + self.p["wb_tail"], lambda: self.g2_done(seg))

    def g2_done(self, seg):
        seg.g2_left -= 1
        self.try_free(seg)

    def write_back(self, seg):
        seg.pending_wb += 1
        start = max(self.t + self.p["wb_start"], self.write_free)
        end = start + LINES
        self.write_free = end
        self.at(end + self.p["write_latency"] + self.p["wb_tail"], lambda: self.wb_done(seg))

    def wb_done(self, seg):
        seg.pending_wb -= 1
        self.try_free(seg)

    def try_free(self, seg):
        if seg.g2_left == 0 and seg.pending_wb == 0 and seg.freed is None:
            seg.freed = self.t
            nxt = seg.index + SLOTS
            if nxt < SEGMENTS:
                self.at(self.t + self.p["free"], lambda: self.start_segment(self.segments[nxt]))

    # reorder-buffer grant, one request a cycle
    def grant(self):
        heads = {}
        if self.load_intake:
            heads["load"] = self.load_intake[0]
        if self.payload_intake:
            heads["pay"] = self.payload_intake[0]
        eligible = []
        for kind, request in heads.items():
            other = "pay" if kind == "load" else "load"
            limit = self.p["rob_shared"]
            if other in heads:
                limit = self.p["rob_half"]
                if kind == "pay" and self.p["payload_share"] is not None:
                    limit = self.p["payload_share"]
                if kind == "load" and self.p["payload_share"] is not None:
                    limit = self.p["rob_shared"] - self.p["payload_share"]
            if self.class_blocks[kind] + request.blocks <= limit and self.free_blocks >= request.blocks:
                eligible.append(kind)
        if not eligible:
            return
        if self.p["order"] == "request":
            kind = self.turn if self.turn in eligible else eligible[0]
            self.turn = "pay" if kind == "load" else "load"
        elif self.p["order"] == "in_step":
            # the class with fewer grants goes first, loads on a tie, with the lead saturating
            kind = eligible[0]
            if len(eligible) == 2:
                kind = "load" if self.lead <= 0 else "pay"
            step = 1 if kind == "load" else -1
            self.lead = max(-self.p["lead_max"], min(self.p["lead_max"], self.lead + step))
        else:
            kind = min(eligible, key=lambda k: heads[k].key)
        request = heads[kind]
        (self.load_intake if kind == "load" else self.payload_intake).pop(0)
        request.granted = self.t
        request.held = request.blocks
        self.class_blocks[kind] += request.blocks
        self.free_blocks -= request.blocks
        for first in range(0, LINES, self.p["burst"]):
            self.ar_queue.append([request, self.p["burst"], None])

    def release_block(self, request):
        request.held -= 1
        self.class_blocks[request.kind] -= 1
        self.free_blocks += 1

    # AR pacing, read IDs and the in-order R stream
    def read_stream(self):
        self.ar_credit = min(self.p["ar_credit"], self.ar_credit + self.p["ar_rate"])
        if self.ar_queue and len(self.in_flight) < self.p["read_ids"] and self.ar_credit >= self.p["burst"]:
            burst = self.ar_queue.pop(0)
            burst[2] = self.t + self.p["read_latency"]
            self.ar_credit -= self.p["burst"]
            self.in_flight.append(burst)
        rate = self.p["r_rate"]
        if self.packet is not None and self.packet.host:
            rate = self.p["r_rate_host"]
        self.r_credit = min(1.0 + rate, self.r_credit + rate)
        if self.in_flight and self.in_flight[0][2] <= self.t and self.r_credit >= 1.0:
            self.r_credit -= 1.0
            self.rob_accesses += 1
            burst = self.in_flight[0]
            burst[1] -= 1
            request = burst[0]
            request.arrived += 1
            if request.kind == "load":
                self.load_queue.append(request)
            elif request.arrived == LINES:
                request.whole = self.t + self.p["offer"]
            if burst[1] == 0:
                self.in_flight.pop(0)

    # load lines into scratch, at the rate the banks leave the load write port
    def load_write(self):
        self.load_credit = min(1.0 + self.p["load_rate"], self.load_credit + self.p["load_rate"])
        if self.rob_accesses >= 2:
            return
        if self.load_queue and self.load_credit >= 1.0:
            self.load_credit -= 1.0
            request = self.load_queue.pop(0)
            request.written += 1
            if request.written % BLOCK_LINES == 0:
                self.release_block(request)
            if request.written == LINES:
                self.at(self.t + 2, request.on_done)

    # port B: reads ahead of the builder into a payload queue of one packet
    def port_b(self):
        self.fetch_credit = min(1.0 + self.p["port_b_rate"], self.fetch_credit + self.p["port_b_rate"])
        sends = self.local_queue
        if self.packet is not None and not self.packet.host:
            sends = [self.packet] + sends
        fetch = next((s for s in sends if s.read < LINES), None)
        if fetch is None or self.payload_queue >= LINES:
            return
        if self.fetch_credit >= 1.0:
            self.fetch_credit -= 1.0
            fetch.read += 1
            self.payload_queue += 1

    def ready(self, send):
        if send.host:
            return send.request.whole is not None and send.request.whole <= self.t
        if send.released + self.p["builder"] > self.t:
            return False
        need = LINES if self.p["head_start"] is None else min(LINES, self.p["head_start"])
        return send.read >= need

    def pick(self):
        heads = [q[0] for q in (self.host_queue, self.local_queue) if q]
        oldest = self.p["oldest_first"]
        if oldest == "tail":
            oldest = self.segments[-1].start is not None
        if oldest:
            heads = sorted(heads, key=lambda s: (s.seg.index, s.order))
        else:
            heads = sorted(heads, key=lambda s: s.order)
        for send in heads:
            if self.ready(send):
                return send
        return None

    def idle_class(self):
        if not self.host_queue and not self.local_queue and not self.release_queue:
            return "no_send"
        host = self.host_queue[0] if self.host_queue else None
        local = self.local_queue[0] if self.local_queue else None
        if host is not None and (local is None or host.order < local.order):
            return "host_wait"
        if local is not None:
            return "scratch_wait"
        return "host_wait"

    # TX: a header beat, then the payload beats
    def tx(self):
        if self.packet is None:
            send = self.pick()
            if send is None:
                self.count(self.idle_class())
                return
            self.packet = send
            self.packet_beats = 0
            send.start = self.t
            (self.host_queue if send.host else self.local_queue).remove(send)
            self.count("header")
            return
        send = self.packet
        if not send.host and send.read <= self.packet_beats:
            self.count("scratch_wait")
            return
        self.packet_beats += 1
        if not send.resend:
            self.payload_beats += 1
        if send.host:
            self.rob_accesses += 1
        else:
            self.payload_queue -= 1
        if self.first_beat is None:
            self.first_beat = self.t
        if send.resend:
            self.count("resend")
        else:
            self.last_beat = self.t
            self.count("payload")
        if send.host and self.packet_beats % BLOCK_LINES == 0:
            self.release_block(send.request)
        if self.packet_beats == LINES:
            send.end = self.t
            self.packet = None
            for action in send.on_end:
                action(send)

    def count(self, name):
        if self.first_beat is None:
            return
        self.running[name] += 1
        if name == "payload":
            self.classes = dict(self.running)

    def run(self, limit=60000):
        for seg, when in zip(self.segments[:SLOTS], self.p["starts"]):
            self.at(when, lambda s=seg: self.start_segment(s))
        while self.t < limit:
            self.t += 1
            while self.events and self.events[0][0] <= self.t:
                _, _, action = heapq.heappop(self.events)
                action()
            self.rob_accesses = 0
            self.enter_builder()
            self.tx()
            self.grant()
            self.read_stream()
            self.load_write()
            self.port_b()
            if all(s.freed is not None for s in self.segments):
                break
        return self

    def report(self):
        span = self.last_beat - self.first_beat + 1
        base = self.first_beat
        lines = []
        for seg in self.segments:
            life = seg.freed - seg.start
            lines.append(f"segment {seg.index} slot {seg.slot} start {seg.start - base:6d} "
                         f"loads done +{seg.load_done - seg.start:5d} life {life:6d}")
        for slot in range(SLOTS):
            first, second = self.segments[slot], self.segments[slot + SLOTS]
            total = (first.freed - first.start) + (second.freed - second.start)
            lines.append(f"slot {slot} lives {first.freed - first.start} + "
                         f"{second.freed - second.start} = {total}")
        for name, cycles in self.classes.items():
            lines.append(f"{name:14s} {cycles:6d} {100 * cycles / span:5.1f}%")
        lines.append(f"span {span}, payload {100 * self.payload_beats / span:.1f}%, "
                     f"first beat {base}, last free {max(s.freed for s in self.segments)}, "
                     f"{self.refused} step-0 chunks refused, pool peak {self.pool_peak} lines, "
                     f"last release {max(s.freed for s in self.segments) - self.last_beat} "
                     f"cycles after the last data beat")
        return "\n".join(lines)


def main():
    # for example: bandwidth_budget.py --set payload_share=68 --set order=in_step
    parser = argparse.ArgumentParser()
    parser.add_argument("--set", action="append", default=[], help="name=value")
    parser.add_argument("--ranks", type=int, default=8)
    args = parser.parse_args()
    params = {}
    for item in args.set:
        name, value = item.split("=", 1)
        try:
            params[name] = eval(value, {})
        except (NameError, SyntaxError):
            params[name] = value

    # one seed of partner lags per rank; the lowest rank is shown in full
    models = [Model(dict(params, seed=rank + 1)).run() for rank in range(args.ranks)]
    figures = [m.payload_beats / (m.last_beat - m.first_beat + 1) for m in models]
    lowest = min(range(len(models)), key=lambda i: figures[i])
    print(models[lowest].report())
    finish = [max(s.freed for s in m.segments) for m in models]
    print(f"ranks {100 * min(figures):.1f}% to {100 * max(figures):.1f}%, "
          f"mean {100 * sum(figures) / len(figures):.1f}%, "
          f"lowest rank {lowest}, last buffers freed {max(finish)} cycles after admission")


if __name__ == "__main__":
    main()
