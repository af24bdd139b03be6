#!/usr/bin/env python3
"""Cycle model of one rank in the bandwidth test, for the budget in the architecture document."""

import argparse
import heapq
import itertools
import random

CHUNK_LINES = 128
BLOCK_LINES = 8
CHUNKS = 64
WINDOW = 16

# lines sent and received at each step, and what the receive does
STEPS = (
    ("halve0", 64, "combine"),
    ("halve1", 32, "combine"),
    ("halve2", 16, "combine"),
    ("gather0", 16, "store"),
    ("gather1", 32, "store"),
    ("gather2", 64, "direct"),
)
LAST = len(STEPS) - 1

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
    send_depth=8,
    pool_lines=512,
    start_gap=3,
    load_issue=1,
    early_release=3,
    admit=3,
    release=4,
    builder=2,
    offer=3,
    post=3,
    receive=7,
    store=8,
    wb_start=3,
    wb_tail=26,
    free=3,
    seed=1,

    # orders under study
    tx_order="older",
    fetch_order="release",
    read_order="alternate",
    tail_only=False,
    whole_queue=False,

    # changes beyond an order
    payload_lines=CHUNK_LINES,
    early_step=None,
    free_after_reads=False,

    # fitted rather than derived, the lag and the load rate to the per-chunk tree
    r_rate_host=0.8,
    load_rate=0.55,
    port_b_rate=0.93,
    lag_low=0,
    lag_high=400,
    completion=1040,
)


class Request:
    def __init__(self, kind, chunk, lines):
        self.kind, self.chunk, self.lines = kind, chunk, lines
        self.blocks = lines // BLOCK_LINES
        self.arrived = 0
        self.written = 0
        self.whole = None


class Send:
    def __init__(self, chunk, step, host, lines):
        self.chunk, self.step, self.host, self.lines = chunk, step, host, lines
        self.request = Request("pay", chunk, lines) if host else None
        self.resend = False
        self.order = None
        self.released = None
        self.read = 0
        self.fetched = None
        self.start = None
        self.end = None
        self.on_end = None


class Chunk:
    def __init__(self, index):
        self.index = index
        self.start = None
        self.load = Request("load", self, CHUNK_LINES // 2)
        self.load_done = None
        self.arrival = None
        self.pooled = False
        self.done = [None] * len(STEPS)
        self.write_backs = 0
        self.gathered = False
        self.freed = None
        self.early_sent = False
        self.last_sent = False


class Model:
    def __init__(self, params):
        self.p = dict(BASE, **params)
        self.t = 0
        self.events = []
        self.counter = itertools.count()
        self.orders = itertools.count()
        self.random = random.Random(self.p["seed"])
        self.chunks = [Chunk(i) for i in range(CHUNKS)]
        self.next_chunk = 0

        # DMA reads
        self.intake = {"load": [], "pay": []}
        self.held = {"load": 0, "pay": 0}
        self.turn = "load"
        self.ar_queue = []
        self.ar_credit = self.p["ar_credit"]
        self.in_flight = []
        self.r_credit = 0.0
        self.load_queue = []
        self.load_credit = 0.0
        self.rob_accesses = 0

        # send paths, packet builder and TX
        self.paths = {True: [], False: []}
        self.queues = {True: [], False: []}
        self.payload_queue = 0
        self.fetch_credit = 0.0
        self.packet = None
        self.beats = 0
        self.first_local = None
        self.waits = {True: [], False: []}

        # network, pool and write path
        self.rx_free = 0
        self.write_free = 0
        self.pool = 0
        self.pool_peak = 0
        self.refused = 0

        self.first_beat = None
        self.last_beat = None
        self.payload_beats = 0
        self.running = {}
        self.classes = {}

    def at(self, when, action):
        heapq.heappush(self.events, (max(when, self.t + 1), next(self.counter), action))

    # Chunk c takes the ring buffer of chunk c - 16, and chunks start in order.
    def start_next(self):
        if self.next_chunk == CHUNKS:
            return
        chunk = self.chunks[self.next_chunk]
        if chunk.index >= WINDOW and self.chunks[chunk.index - WINDOW].freed is None:
            return
        self.next_chunk += 1
        chunk.start = self.t
        self.at(self.t + self.p["load_issue"], lambda: self.intake["load"].append(chunk.load))
        if not chunk.early_sent:
            self.early_send(chunk)
        self.at(self.t + self.p["start_gap"], self.start_next)

    def early_send(self, chunk):
        chunk.early_sent = True
        send = Send(chunk, 0, True, STEPS[0][1])
        send.on_end = lambda s: self.partner_early(chunk, s)
        self.at(self.t + self.p["early_release"], lambda: self.release(send))

    def release(self, send):
        send.order = next(self.orders)
        self.paths[send.host].append(send)

    # Host and local sends reach the packet builder on separate paths.
    def enter_builder(self):
        for host, path in self.paths.items():
            if path and len(self.queues[host]) < self.p["send_depth"]:
                send = path.pop(0)
                send.released = self.t
                self.queues[host].append(send)
                if host:
                    self.intake["pay"].append(send.request)

    # The partner mirrors our sends, so its packet of a step leaves after ours by a drawn lag.
    # The transport forwards a packet once its last beat is in, and RX takes one at a time.
    def arrive(self, send):
        lag = self.random.randint(self.p["lag_low"], self.p["lag_high"])
        ready = send.end + self.p["transport"] + lag
        start = max(ready, self.rx_free)
        self.rx_free = start + send.lines + 1
        return start + 1, start + send.lines + 1

    # halving step 0: the partner's early send of our kept half
    def partner_early(self, chunk, send):
        start, end = self.arrive(send)
        self.at(start, lambda: self.early_land(chunk, start, end))

    # A half that lands before its receive is posted waits in the pool. With the quota full it
    # is refused, and the partner resends it from host memory once the retry is back.
    def early_land(self, chunk, start, end):
        posted = chunk.load_done is not None and chunk.load_done + self.p["post"] <= self.t
        if not posted:
            if self.pool + STEPS[0][1] > self.p["pool_lines"]:
                self.refused += 1
                self.at(end + self.p["transport"], lambda: self.resend(chunk))
                return
            self.pool += STEPS[0][1]
            self.pool_peak = max(self.pool_peak, self.pool)
            chunk.pooled = True
        chunk.arrival = (start, end)
        self.at(end, lambda: self.early_combine(chunk))

    def resend(self, chunk):
        send = Send(chunk, 0, True, STEPS[0][1])
        send.resend = True
        send.on_end = lambda s: self.partner_early(chunk, s)
        self.release(send)

    def early_combine(self, chunk):
        if chunk.load_done is None or chunk.arrival is None or chunk.done[0] is not None:
            return
        if chunk.arrival[1] > self.t:
            return
        posted = chunk.load_done + self.p["post"]
        start, end = chunk.arrival
        replay = max(0, min(STEPS[0][1], posted - start))
        done = max(end, posted + replay) + self.p["receive"]
        chunk.done[0] = done
        if chunk.pooled:
            self.at(done, self.pool_free)
        self.at(done, lambda: self.post(chunk, 1))

    def pool_free(self):
        self.pool -= STEPS[0][1]

    # later steps: one local send and one receive each
    def post(self, chunk, step):
        send = Send(chunk, step, False, STEPS[step][1])
        send.on_end = lambda s: self.received(chunk, step, s)
        self.at(self.t + self.p["admit"] + self.p["release"], lambda: self.release(send))

    def received(self, chunk, step, send):
        if step == LAST:
            chunk.last_sent = True
            self.try_free(chunk)
        start, end = self.arrive(send)
        kind = STEPS[step][2]
        if kind == "direct":
            end = max(end, self.write_free + send.lines)
            self.write_free = end
            self.at(end + self.p["write_latency"] + self.p["wb_tail"], lambda: self.gathered(chunk))
            return
        done = end + self.p["receive" if kind == "combine" else "store"]
        self.at(done, lambda: self.step_done(chunk, step))

    def step_done(self, chunk, step):
        chunk.done[step] = self.t
        # the early send of the chunk that will take this buffer, ahead of its start
        if step == self.p["early_step"] and chunk.index + WINDOW < CHUNKS:
            later = self.chunks[chunk.index + WINDOW]
            if later.start is None and not later.early_sent:
                self.early_send(later)
        if step == LAST - 1:
            self.write_back(chunk)
        self.post(chunk, step + 1)

    # the kept half goes back beside the last step's send
    def write_back(self, chunk):
        chunk.write_backs += 1
        start = max(self.t + self.p["wb_start"], self.write_free)
        self.write_free = start + CHUNK_LINES // 2
        self.at(self.write_free + self.p["write_latency"] + self.p["wb_tail"],
                lambda: self.written_back(chunk))

    def written_back(self, chunk):
        chunk.write_backs -= 1
        self.try_free(chunk)

    def gathered(self, chunk):
        chunk.done[LAST] = self.t
        chunk.gathered = True
        self.try_free(chunk)

    # With free_after_reads the buffer goes once the last send and the write-back have read it.
    def try_free(self, chunk):
        done = chunk.last_sent if self.p["free_after_reads"] else chunk.gathered
        if done and chunk.write_backs == 0 and chunk.freed is None:
            chunk.freed = self.t
            self.at(self.t + self.p["free"], self.start_next)

    # loads, sends, chunk_loads or chunk_sends, where the chunk orders go by chunk first
    def read_key(self, request):
        order = self.p["read_order"]
        first = 0 if (request.kind == "load") == order.endswith("loads") else 1
        if order.startswith("chunk"):
            return (request.chunk.index, first)
        return (first,)

    # reorder-buffer grant, one request a cycle, each class held to its half while both wait
    def grant(self):
        heads = {kind: queue[0] for kind, queue in self.intake.items() if queue}
        eligible = []
        for kind, request in heads.items():
            limit = self.p["rob_half"] if len(heads) == 2 else self.p["rob_shared"]
            free = self.p["rob_shared"] - sum(self.held.values())
            if self.held[kind] + request.blocks <= limit and free >= request.blocks:
                eligible.append(kind)
        if not eligible:
            return
        if self.p["read_order"] == "alternate" or len(eligible) == 1:
            kind = self.turn if self.turn in eligible else eligible[0]
            self.turn = "pay" if kind == "load" else "load"
        else:
            kind = min(eligible, key=lambda k: self.read_key(heads[k]))
        request = self.intake[kind].pop(0)
        self.held[kind] += request.blocks
        for _ in range(0, request.lines, self.p["burst"]):
            self.ar_queue.append([request, self.p["burst"], None])

    def release_block(self, request):
        self.held[request.kind] -= 1

    # AR pacing, read IDs and the in-order R stream
    def read_stream(self):
        self.ar_credit = min(self.p["ar_credit"], self.ar_credit + self.p["ar_rate"])
        if self.ar_queue and len(self.in_flight) < self.p["read_ids"] and self.ar_credit >= self.p["burst"]:
            burst = self.ar_queue.pop(0)
            burst[2] = self.t + self.p["read_latency"]
            self.ar_credit -= self.p["burst"]
            self.in_flight.append(burst)
        rate = self.p["r_rate_host"] if self.packet is not None and self.packet.host else self.p["r_rate"]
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
            elif request.arrived == request.lines:
                request.whole = self.t + self.p["offer"]
            if burst[1] == 0:
                self.in_flight.pop(0)

    # The load write port takes only banks the other ports leave free, and the reorder buffer's
    # two banks serve R writes and packet reads first.
    def load_write(self):
        self.load_credit = min(1.0 + self.p["load_rate"], self.load_credit + self.p["load_rate"])
        if self.rob_accesses >= 2 or not self.load_queue or self.load_credit < 1.0:
            return
        self.load_credit -= 1.0
        request = self.load_queue.pop(0)
        request.written += 1
        if request.written % BLOCK_LINES == 0:
            self.release_block(request)
        if request.written == request.lines:
            self.at(self.t + 2, lambda: self.loaded(request.chunk))

    def loaded(self, chunk):
        chunk.load_done = self.t
        self.early_combine(chunk)

    # port B reads ahead of the builder into a payload queue of 128 lines
    def port_b(self):
        self.fetch_credit = min(1.0 + self.p["port_b_rate"], self.fetch_credit + self.p["port_b_rate"])
        sends = self.queues[False]
        if self.p["whole_queue"]:
            sends = sorted(sends, key=self.preference)
        if self.p["fetch_order"] == "steps":
            # a send the fetcher has begun keeps its place, the others go by step
            begun = [s for s in sends if 0 < s.read < s.lines]
            rest = sorted((s for s in sends if s.read == 0), key=lambda s: (s.step, s.order))
            sends = begun + rest
        if self.packet is not None and not self.packet.host:
            sends = [self.packet] + sends
        fetch = next((s for s in sends if s.read < s.lines), None)
        if fetch is not None and fetch.read == 0 and fetch.fetched is None:
            fetch.fetched = next(self.orders)
        if fetch is None or self.payload_queue >= self.p["payload_lines"] or self.fetch_credit < 1.0:
            return
        self.fetch_credit -= 1.0
        fetch.read += 1
        self.payload_queue += 1

    def ready(self, send):
        if send.host:
            return send.request.whole is not None and send.request.whole <= self.t
        return send.released + self.p["builder"] <= self.t and send.read >= send.lines

    # The builder sees the two queue heads, or every queued send with whole_queue, and starts
    # the preferred one if it is ready, else the next that is.
    def heads(self):
        if self.p["whole_queue"]:
            heads = self.queues[True] + self.queues[False]
        else:
            heads = [queue[0] for queue in self.queues.values() if queue]
            if self.p["fetch_order"] == "steps" and self.queues[False]:
                # local sends start in fetch order
                local = min(self.queues[False], key=lambda s: (
                    s.fetched is None, s.fetched or 0, s.step, s.order))
                heads = self.queues[True][:1] + [local]
        return sorted(heads, key=self.preference)

    def preference(self, send):
        order = self.p["tx_order"]
        if self.p["tail_only"] and self.chunks[-1].start is None:
            order = "older"
        if order == "chunk":
            return (send.chunk.index, send.order)
        if order == "steps":
            return (send.step, send.order)
        return (send.order,)

    def idle_class(self):
        heads = self.heads()
        if not heads:
            cause = "no send"
        else:
            cause = "host wait" if heads[0].host else "scratch wait"
        if self.first_local is None:
            return "fill, " + cause
        if self.chunks[-1].start is not None:
            return "tail, " + cause
        return cause

    # TX: a header beat, then the payload beats
    def tx(self):
        if self.packet is None:
            send = next((s for s in self.heads() if self.ready(s)), None)
            if send is None:
                self.count(self.idle_class())
                return
            self.queues[send.host].remove(send)
            self.packet = send
            self.beats = 0
            send.start = self.t
            self.waits[send.host].append(self.t - send.released)
            if not send.host and self.first_local is None:
                self.first_local = self.t
            self.count("header")
            return
        send = self.packet
        self.beats += 1
        if send.host:
            self.rob_accesses += 1
            if self.beats % BLOCK_LINES == 0:
                self.release_block(send.request)
        else:
            self.payload_queue -= 1
        if self.first_beat is None:
            self.first_beat = self.t
        if send.resend:
            self.count("resend")
        else:
            self.payload_beats += 1
            self.last_beat = self.t
            self.count("payload")
        if self.beats == send.lines:
            send.end = self.t
            self.packet = None
            send.on_end(send)

    def count(self, name):
        if self.first_beat is None:
            return
        self.running[name] = self.running.get(name, 0) + 1
        if name == "payload":
            self.classes = dict(self.running)

    def run(self, limit=60000):
        self.at(0, self.start_next)
        while self.t < limit and any(c.freed is None for c in self.chunks):
            self.t += 1
            while self.events and self.events[0][0] <= self.t:
                heapq.heappop(self.events)[2]()
            self.rob_accesses = 0
            self.enter_builder()
            self.tx()
            self.grant()
            self.read_stream()
            self.load_write()
            self.port_b()
        return self

    def span(self):
        return self.last_beat - self.first_beat + 1

    def share(self):
        return self.payload_beats / self.span()

    def last_free(self):
        return max(c.freed for c in self.chunks)

    def report(self, chunks):
        base = self.first_beat
        lines = []
        if chunks:
            for c in self.chunks:
                ends = " ".join(f"{name} {done - c.start}" for (name, _, _), done in zip(STEPS, c.done))
                lines.append(f"chunk {c.index:2d} starts {c.start - base:6d}, loads done "
                             f"+{c.load_done - c.start}, step ends {ends}, freed +{c.freed - c.start}")
        lives = [c.freed - c.start for c in self.chunks]
        lines.append(f"chunk lives {min(lives)} to {max(lives)}, mean {sum(lives) / len(lives):.0f}, "
                     f"first wave mean {sum(lives[:WINDOW]) / WINDOW:.0f}")
        idle = 0
        for name in sorted(self.classes):
            cycles = self.classes[name]
            if name not in ("payload", "header", "resend"):
                idle += cycles
            lines.append(f"{name:20s} {cycles:6d} {100 * cycles / self.span():5.1f}%")
        lines.append(f"{'idle':20s} {idle:6d} {100 * idle / self.span():5.1f}%")
        waits = [sum(w) / len(w) for w in (self.waits[True], self.waits[False])]
        lines.append(f"mean wait from the builder's queue to the header, host {waits[0]:.0f}, "
                     f"local {waits[1]:.0f}")
        lines.append(f"span {self.span()}, payload {100 * self.share():.1f}%, first beat {base}, "
                     f"last chunk starts {self.chunks[-1].start - base}, last free {self.last_free()}, "
                     f"{self.refused} early halves refused, pool peak {self.pool_peak} lines")
        return "\n".join(lines)


def main():
    # for example: bandwidth_budget.py --set tx_order=chunk --set read_order=loads
    parser = argparse.ArgumentParser()
    parser.add_argument("--set", action="append", default=[], help="name=value")
    parser.add_argument("--ranks", type=int, default=8)
    parser.add_argument("--chunks", action="store_true", help="print every chunk of the lowest rank")
    parser.add_argument("--groups", type=int, default=1,
                        help="groups of seeds, each group's lowest rank printed at the end")
    args = parser.parse_args()
    params = {}
    for item in args.set:
        name, value = item.split("=", 1)
        try:
            params[name] = eval(value, {})
        except (NameError, SyntaxError):
            params[name] = value

    # one seed of partner lags per rank, and the lowest rank in full
    models = [Model(dict(params, seed=rank + 1)).run() for rank in range(args.ranks)]
    lowest = min(models, key=Model.share)
    print(lowest.report(args.chunks))
    shares = [100 * m.share() for m in models]
    last = max(m.last_free() for m in models)
    print(f"ranks {min(shares):.1f}% to {max(shares):.1f}%, mean {sum(shares) / len(shares):.1f}%, "
          f"lowest rank {models.index(lowest)}, last free {last} cycles after admission, "
          f"doorbell to the last completion about {last + lowest.p['completion']}")

    # The lags make one group's lowest rank swing by a point or two, so orders are compared
    # over several groups.
    if args.groups > 1:
        lows, means = [min(shares)], [sum(shares) / len(shares)]
        for group in range(1, args.groups):
            group_shares = [100 * Model(dict(params, seed=100 * group + rank + 1)).run().share()
                            for rank in range(args.ranks)]
            lows.append(min(group_shares))
            means.append(sum(group_shares) / len(group_shares))
        print(f"lowest rank per group {' '.join(f'{x:.1f}%' for x in lows)}, mean of the lowest "
              f"{sum(lows) / len(lows):.1f}%, mean over the ranks {sum(means) / len(means):.1f}%")


if __name__ == "__main__":
    main()
