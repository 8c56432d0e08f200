"""Scoreboard: the block's message stream and requests against the reference model."""

import collections

from . import exchange as ex
from .model import FeedRecord, Jump, StreamAssembler, good_arrivals, learned_seq, walk
from .stream import KIND_MESSAGE

REQUEST_TTL = 64


class Scoreboard:
    def __init__(self, bench):
        self.bench = bench
        self.assembler = StreamAssembler(bench.errors)
        bench.stream.on_transfer.append(self.assembler.push)
        self.jumps = collections.defaultdict(list)
        self.summary = {}

    def jump(self, feed, value=None):
        """A host command issued now may move the feed's stream to value (None: learned)."""
        self.jumps[feed].append(Jump(self.bench.cycle, value))

    def learn(self, feed, applied):
        """A LEARN applied by cycle applied: the stream must move to the first good data packet after it."""
        self.jumps[feed].append(Jump(applied, learn=True))

    def records(self):
        return [record for driver in self.bench.drivers for record in driver.sent]

    def check(self, feeds=None, gap_slack=2000, allow_refused_gaps=False, end_open=False, strict_requests=True):
        bench = self.bench
        errors = bench.errors
        exchange = bench.exchange
        feeds = range(len(exchange.feeds)) if feeds is None else feeds
        records = {}
        for index in feeds:
            feed = exchange.feeds[index]
            records[index] = FeedRecord(index, feed.first_seq, feed.messages, feed.end_seq, feed.next_seq)
        if self.assembler.current:
            errors.append((None, "the stream ends inside a message"))
        if self.assembler.open_packet is not None:
            errors.append((None, f"the stream ends inside packet {self.assembler.open_packet.index}"))
        items = [item for item in self.assembler.kept() if item.feed in records]
        for feed, jumps in self.jumps.items():
            for jump in jumps:
                if jump.learn and jump.value is None:
                    jump.value = learned_seq(self.records(), feed, jump.cycle)
                    if jump.value is None:
                        errors.append((jump.cycle, f"feed {feed}: no good data packet came after LEARN"))
        delivered, gaps, ends, next_seq, self.jumps_left = walk(items, records, errors, self.jumps, end_open)

        # A gap may only cover messages that no good copy brought in time.
        arrivals = good_arrivals(self.records())
        covered_delivered = 0
        for feed, markers in gaps.items():
            for first, count, cycle in markers:
                for seq in range(first, first + count):
                    arrival = arrivals.get((feed, seq))
                    if arrival is not None and arrival[0] + gap_slack < cycle:
                        covered_delivered += 1
                        if not allow_refused_gaps and covered_delivered <= 20:
                            errors.append((cycle, f"feed {feed}: gap marker covers message {seq}, which line "
                                                  f"{arrival[1]} ({arrival[2]}) delivered good in cycle {arrival[0]}"))

        # Requests
        request_errors = self.check_requests(strict_requests, arrivals)
        cancelled = sum(packet.bad for packet in self.assembler.packets)
        self.summary = dict(
            messages=sum(len(seqs) for seqs in delivered.values()),
            gap_markers=sum(len(markers) for markers in gaps.values()),
            gap_messages=sum(count for markers in gaps.values() for _, count, _ in markers),
            gap_over_delivered=covered_delivered,
            ends=sum(len(seqs) for seqs in ends.values()),
            cancelled_packets=cancelled,
            cancel_transfers=self.assembler.cancel_transfers,
            requests=len(bench.requests),
            request_errors=request_errors,
            answers=len(bench.server.answers),
            transfers=len(bench.stream.transfers),
        )
        self.delivered = delivered
        self.gaps = gaps
        return self.summary

    def check_requests(self, strict, arrivals, slack=2000):
        bench = self.bench
        problems = 0
        for request in bench.requests:
            cycle = request["cycle"]
            wrong = []
            if request["dst_mac"] != ex.SERVER_MAC or request["src_mac"] != ex.LOCAL_MAC:
                wrong.append("MAC addresses")
            if (request["src_ip"], request["dst_ip"]) != (ex.LOCAL_IP, ex.SERVER_IP):
                wrong.append("IP addresses")
            if (request["src_port"], request["dst_port"]) != (ex.LOCAL_PORT, ex.SERVER_PORT):
                wrong.append("UDP ports")
            if request["ttl"] != REQUEST_TTL:
                wrong.append(f"TTL {request['ttl']}")
            if not request["checksums_ok"]:
                wrong.append("checksums")
            if request["vlan"] != bench.exchange.vlan:
                wrong.append(f"VLAN {request['vlan']}")
            feed = bench.exchange.feed_by_session(request["session"])
            if feed is None:
                wrong.append(f"session {request['session']!r}")
            elif not 1 <= request["count"] <= bench.request_max:
                wrong.append(f"count {request['count']}")
            elif strict:
                # The first message asked for must not have come good well before the request.
                arrival = arrivals.get((feed.index, request["seq"]))
                if arrival is not None and arrival[0] + slack < cycle:
                    wrong.append(f"message {request['seq']} came good on line {arrival[1]} in cycle {arrival[0]}")
            if wrong:
                problems += 1
                if problems <= 20:
                    bench.errors.append((cycle, f"request on line {request['line']} for {request['seq']}+"
                                                f"{request['count']}: wrong {', '.join(wrong)}"))
        return problems

    def latency(self):
        """Worst cycles from a message's last-byte block, and a packet's FCS block, to its last transfer."""
        copies = collections.defaultdict(list)
        for record in self.records():
            if record.packet is None or record.end_cycle is None or record.fate == "lost":
                continue
            ends = record.message_end_cycles()
            for offset, block_cycle in enumerate(ends):
                last = offset == len(ends) - 1
                copies[(record.packet.feed, record.packet.seq + offset)].append(
                    (block_cycle, record.end_cycle if last else None))
        message_worst = packet_worst = inner_worst = 0
        measured = 0
        for item in self.assembler.kept():
            if item.kind != KIND_MESSAGE:
                continue
            candidates = [entry for entry in copies.get((item.feed, item.seq), []) if entry[0] is not None
                          and entry[0] <= item.cycle]
            if not candidates:
                continue
            block_cycle, fcs_cycle = max(candidates)
            measured += 1
            message_worst = max(message_worst, item.cycle - block_cycle)
            if fcs_cycle is not None:
                packet_worst = max(packet_worst, item.cycle - fcs_cycle)
            else:
                inner_worst = max(inner_worst, item.cycle - block_cycle)
        # Messages other than a packet's last do not wait for the verdict
        self.inner_latency_worst = inner_worst
        return measured, message_worst, packet_worst
