# ============================================================================
# replay_model.py : Cycle model of the replay window and retry control
# ============================================================================

from dataclasses import dataclass, field

SEQ_SPACE = 1024
BANK_ROWS = 64
QUEUE_DEPTH = 8
PEER_WINDOW = {0: 64, 1: 128, 2: 256}


def diff(value, base):
    """Distance from base up to value, modulo the sequence space."""
    return (value - base) % SEQ_SPACE


def header(ack, msg=0, data=0, seq=0):
    return (data << 31) | (seq << 21) | (ack << 11) | msg


def msg_selective(offset):
    return (0b01 << 9) | offset


def msg_go_back():
    return (0b011 << 8)


def msg_credit(cls, value):
    return (1 << 10) | (cls << 8) | value


@dataclass
class Inputs:
    rst: int = 0
    link_down: int = 0
    retrain: int = 0
    peer_depth: int = 2
    peer_valid: int = 0
    peer_ack: int = 0
    peer_msg: int = 0
    new_take: int = 0
    rep_take: int = 0
    sleep_all: int = 0


@dataclass
class Outputs:
    new_ok: int = 0
    new_seq: int = 0
    rep_valid: int = 0
    rep_seq: int = 0
    bank_en: int = 0
    bank_we: int = 0
    bank_addr: dict = field(default_factory=dict)
    bank_sleep: int = 0
    next_seq: int = 0
    oldest_seq: int = 0
    window_full: int = 0
    empty: int = 0
    replay_event: int = 0
    go_back_event: int = 0
    protocol_event: int = 0
    # Not ports: why the cycle went as it did, for coverage
    collision: int = 0
    overflow: int = 0
    stale_ack: int = 0


class ReplayModel:
    """Sequence window, ACK and RETRY rules, selective queue and go-back walk.

    Timing: a peer header is registered and acts one cycle after it is
    presented. A replay read is issued from the state at the start of the
    cycle and offered from the next cycle until taken. Bank sleep follows the
    state of the next cycle and is registered.
    """

    def __init__(self, depth):
        self.depth = depth
        self.banks = depth // BANK_ROWS
        self.sleep_reset = ((1 << self.banks) - 1) & ~1
        self.reset()
        # Random power-up values are never seen: reset precedes every check
        self.sleep = self.sleep_reset
        self.sleep_q = (1 << self.banks) - 1

    def reset(self):
        self.next_seq = 0
        self.oldest = 0
        self.peer = None  # (next, target, offset, retry, go_back)
        self.walk_active = False
        self.walk_seq = 0
        self.walk_end = 0
        self.queue = []
        self.rep_valid = False
        self.rep_seq = 0

    def bank(self, seq):
        return (seq // BANK_ROWS) % self.banks

    # ------------------------------------------------------------------------
    # One cycle
    # ------------------------------------------------------------------------

    def outputs(self, inp):
        """Outputs of this cycle, before the takes are known."""
        clear = inp.rst or inp.link_down
        out = Outputs()
        in_flight = diff(self.next_seq, self.oldest)
        window = min(self.depth, PEER_WINDOW.get(inp.peer_depth, 64))
        out.window_full = int(in_flight >= window)
        out.empty = int(in_flight == 0 and not self.rep_valid)
        out.new_seq = self.next_seq
        out.next_seq = self.next_seq
        out.oldest_seq = self.oldest
        out.rep_seq = self.rep_seq
        out.rep_valid = int(self.rep_valid and not clear)
        out.bank_sleep = self.sleep

        head_live = bool(self.queue) and diff(self.queue[0], self.oldest) < in_flight
        read_want = head_live or self.walk_active
        read_seq = self.queue[0] if head_live else self.walk_seq
        ready = ~(self.sleep | self.sleep_q)
        collision = read_want and self.bank(read_seq) == self.bank(self.next_seq)
        out.new_ok = int(
            not clear
            and not inp.sleep_all
            and not out.window_full
            and not self.rep_valid
            and not collision
            and bool(ready >> self.bank(self.next_seq) & 1)
        )
        out.collision = int(collision and not clear and not out.window_full and not self.rep_valid)
        self._cycle = (clear, in_flight, head_live, read_want, read_seq)
        return out

    def step(self, inp, out):
        """Complete the outputs with the takes, then advance the state."""
        clear, in_flight, head_live, read_want, read_seq = self._cycle
        rep_taken = bool(inp.rep_take and out.rep_valid)
        write = bool(inp.new_take and out.new_ok)
        read = (not clear) and read_want and (not self.rep_valid or rep_taken)

        # Peer header registered last cycle: ACK first, then RETRY against U
        ack_ok = go_back = selective = False
        oldest_after = self.oldest
        if self.peer is not None:
            peer_next, target, offset, retry, go = self.peer
            ack_ok = diff(peer_next, self.oldest) <= in_flight
            if ack_ok:
                oldest_after = peer_next
            live_after = diff(self.next_seq, oldest_after)
            if retry and go:
                go_back = True
            elif retry:
                selective = diff(target, oldest_after) < live_after
        restart = go_back or inp.retrain

        # Selective queue, merged against itself and the walk ahead
        overflow = False
        push = False
        if selective and not restart:
            target = self.peer[1]
            target_offset = diff(target, self.oldest)
            walked = self.walk_active and diff(self.walk_seq, self.oldest) <= target_offset < diff(
                self.walk_end, self.oldest
            )
            if target in self.queue or walked:
                pass
            elif len(self.queue) == QUEUE_DEPTH:
                overflow = True
            else:
                push = True

        # Port values that depend on the takes
        write_bank = self.bank(self.next_seq)
        read_bank = self.bank(read_seq)
        out.bank_en = (write << write_bank) | (read << read_bank)
        out.bank_we = write << write_bank
        out.bank_addr = {}
        if write:
            out.bank_addr[write_bank] = self.next_seq % BANK_ROWS
        if read:
            out.bank_addr[read_bank] = read_seq % BANK_ROWS
        out.replay_event = int(rep_taken)
        out.go_back_event = int(restart and not clear)
        out.protocol_event = int(not clear and self.peer is not None and not ack_ok)
        out.overflow = int(overflow and not clear)
        out.stale_ack = int(self.peer is not None and not ack_ok and not clear)

        # Next state
        if clear:
            self.reset()
        else:
            if restart:
                self.walk_active = self.next_seq != oldest_after
                self.walk_seq = oldest_after
                self.walk_end = self.next_seq
                self.queue = []
            else:
                if self.walk_active:
                    step = (self.walk_seq + int(read and not head_live)) % SEQ_SPACE
                    offset = diff(step, self.oldest)
                    freed = diff(oldest_after, self.oldest)
                    span = diff(self.walk_end, self.oldest)
                    self.walk_seq = oldest_after if offset < freed else step
                    self.walk_active = max(offset, freed) < span
                queue = list(self.queue)
                if queue and (not head_live or read):
                    queue.pop(0)
                if push:
                    queue.append(self.peer[1])
                self.queue = queue
            if read:
                self.rep_valid, self.rep_seq = True, read_seq
            elif rep_taken:
                self.rep_valid = False
            self.next_seq = (self.next_seq + int(write)) % SEQ_SPACE
            self.oldest = oldest_after

        if clear:
            self.peer = None
        elif inp.peer_valid:
            peer_next = (inp.peer_ack + 1) % SEQ_SPACE
            offset = inp.peer_msg & 0xFF
            retry = (inp.peer_msg >> 9) == 0b01
            go = bool(inp.peer_msg >> 8 & 1)
            self.peer = (peer_next, (peer_next + offset) % SEQ_SPACE, offset, retry, go)
        else:
            self.peer = None

        # Bank sleep of the next cycle
        if inp.rst:
            self.sleep = self.sleep_reset
            self.sleep_q = (1 << self.banks) - 1
        else:
            self.sleep_q = self.sleep
            self.sleep = ~self._awake() & ((1 << self.banks) - 1)
            if inp.sleep_all:
                self.sleep = (1 << self.banks) - 1
        return out

    def _awake(self):
        awake = 0
        count = diff(self.next_seq, self.oldest)
        for b in range(self.banks):
            live = any(self.bank((self.oldest + i) % SEQ_SPACE) == b for i in range(count))
            near = b in (self.bank(self.next_seq), self.bank((self.next_seq + 1) % SEQ_SPACE))
            held = self.rep_valid and self.bank(self.rep_seq) == b
            if live or near or held:
                awake |= 1 << b
        return awake

    # ------------------------------------------------------------------------
    # Views for tests
    # ------------------------------------------------------------------------

    def in_flight(self):
        return diff(self.next_seq, self.oldest)

    def live(self, seq):
        return diff(seq, self.oldest) < self.in_flight()
