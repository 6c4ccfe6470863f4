import block

LINE_A, LINE_B, LINE_R = 0, 1, 2
EMPTY, ADDING, IN, SUSPECT = "empty", "adding", "in", "suspect"
SLOTS = 4
SUSPECT_ROWS = 16


def block_later(a, b):
    """True when block number a is 1 to 127 ahead of b, modulo 256."""
    return 1 <= (a - b) % 256 <= 127


class Copy:
    """One packet copy on a line as the syndrome unit sees it."""

    def __init__(self, line, channel, kind, seq, count, payload, fec=None, bad=False):
        self.line = line
        self.channel = channel
        self.kind = kind              # "data" or "parity"
        self.seq = seq
        self.count = count
        self.payload = payload        # venue payload as received (parity: the 1,478 bytes)
        self.fec = fec                # R only: (parity, position, k, n, block)
        self.bad = bad
        self.header_cycle = None
        self.check_cycle = None
        self.placed = None            # (block, position) or None
        self.added = False
        self.dropped = False          # ring overrun: placed, but its record dropped whole

    def column_bytes(self):
        if self.kind == "parity":
            return bytes(self.payload)
        return block.radio.column_bytes(self.payload)


class Slot:
    def __init__(self, index, channel, number, n, k, b, taken):
        self.index = index
        self.channel = channel
        self.number = number
        self.n, self.k, self.b = n, k, b
        self.taken = taken
        self.states = [EMPTY] * n
        self.rows = [None] * n        # bytes that entered the syndromes
        self.suspect_rows = []        # positions in row order
        self.skip = set()
        self.frozen = False
        self.job = None
        self.closed = False


class Tracker:
    def __init__(self):
        self.valid = False
        self.number = 0
        self.position = 0
        self.seq = None
        self.k = self.n = None


class ChannelState:
    def __init__(self):
        self.tracker = Tracker()
        self.known = {}               # (block, position) -> (first, end)
        self.last_finished = None
        self.refused = set()
        self.latest_r_block = None


class PlacementModel:
    """Transaction-level model of placement, slots, freeze and close of the syndrome unit."""

    def __init__(self, fec_b, settle, timeout, fec_channels):
        self.fec_b = fec_b
        self.settle = settle
        self.timeout = timeout
        self.fec_channels = set(fec_channels)
        self.channels = {}
        self.slots = [None] * SLOTS
        self.jobs = []
        self.events = {"SLOT_SHORTAGE": 0, "BLOCKS_COMPLETE": 0, "BLOCKS_FAST": 0,
                       "BLOCKS_SLOW": 0}
        self.fails = []
        self.settle_due = {}          # slot index -> cycle

    def channel(self, number):
        return self.channels.setdefault(number, ChannelState())

    # PLACEMENT
    def place(self, copy):
        if copy.channel not in self.fec_channels:
            return None
        state = self.channel(copy.channel)
        tracker = state.tracker
        if copy.line == LINE_R:
            parity, position, k, n, number = copy.fec
            if position >= n:
                return None
            if not parity:
                state.known[(number, position)] = (copy.seq, copy.seq + copy.count)
                if not tracker.valid or self._behind(tracker, number, position + 1):
                    tracker.valid = True
                    tracker.number, tracker.position = number, position + 1
                    tracker.seq = copy.seq + copy.count
                    tracker.k, tracker.n = k, n
                    self._wrap(tracker)
            else:
                state.known.setdefault((number, 0), (copy.seq, copy.seq + copy.count))
                if not tracker.valid or block_later(number, tracker.number):
                    tracker.valid = True
                    tracker.number, tracker.position = (number + 1) % 256, 0
                    tracker.seq = None
                    tracker.k, tracker.n = k, n
            return (number, position, k, n)
        if copy.kind != "data":
            return None
        if tracker.valid and tracker.seq is not None and copy.seq == tracker.seq:
            place = (tracker.number, tracker.position, tracker.k, tracker.n)
            tracker.position += 1
            tracker.seq = copy.seq + copy.count
            self._wrap(tracker)
            state.known[place[:2]] = (copy.seq, copy.seq + copy.count)
            return place
        for (number, position), (first, end) in list(state.known.items()):
            if state.last_finished is not None and not block_later(number, state.last_finished):
                continue
            slot = self._slot_of(copy.channel, number)
            k, n = (slot.k, slot.n) if slot else (tracker.k, tracker.n)
            if k is None:
                continue
            if end is not None and copy.seq == end and position + 1 < k:
                state.known[(number, position + 1)] = (copy.seq, copy.seq + copy.count)
                return (number, position + 1, k, n)
            if first is not None and copy.seq + copy.count == first and position >= 1:
                state.known[(number, position - 1)] = (copy.seq, copy.seq + copy.count)
                return (number, position - 1, k, n)
        return None

    def _behind(self, tracker, number, position):
        if block_later(number, tracker.number):
            return True
        return number == tracker.number and tracker.position < position

    def _wrap(self, tracker):
        if tracker.k is not None and tracker.position >= tracker.k:
            tracker.number = (tracker.number + 1) % 256
            tracker.position = 0

    def _slot_of(self, channel, number):
        for slot in self.slots:
            if slot and slot.channel == channel and slot.number == number:
                return slot
        return None

    # ACCUMULATION
    def header(self, copy, cycle):
        self.timers(cycle)
        where = self.place(copy)
        if where is None:
            return
        number, position, k, n = where
        state = self.channel(copy.channel)
        if copy.line == LINE_R:
            if state.latest_r_block is None or block_later(number, state.latest_r_block):
                state.latest_r_block = number
                for slot in self.slots:
                    if slot and slot.channel == copy.channel and block_later(number, slot.number) \
                            and not slot.frozen and not slot.closed:
                        self.settle_due.setdefault(slot.index, cycle + self.settle)
        if state.last_finished is not None and not block_later(number, state.last_finished):
            return
        if number in state.refused:
            return
        slot = self._slot_of(copy.channel, number)
        if slot is None:
            free = [i for i in range(SLOTS) if self.slots[i] is None]
            if not free:
                state.refused.add(number)
                self.events["SLOT_SHORTAGE"] += 1
                return
            slot = Slot(free[0], copy.channel, number, n, k, self.fec_b, cycle)
            self.slots[free[0]] = slot
        if copy.line == LINE_R and (k != slot.k or n != slot.n):
            return
        if position >= slot.n:
            return
        copy.placed = (slot, position)
        # A copy whose record the ring dropped is placed but never added, so its position
        # stays empty for a later copy.
        if slot.states[position] == EMPTY and not slot.frozen and not slot.closed and \
                not copy.dropped:
            slot.states[position] = ADDING
            slot.rows[position] = copy.column_bytes()
            copy.added = True

    def check(self, copy, cycle):
        self.timers(cycle)
        if copy.placed is None:
            return
        slot, position = copy.placed
        if self.slots[slot.index] is not slot:
            return
        if not copy.added:
            if not copy.bad:
                slot.skip.add(position)
            return
        if copy.bad:
            slot.states[position] = SUSPECT
            if len(slot.suspect_rows) < SUSPECT_ROWS:
                slot.suspect_rows.append(position)
            return
        slot.states[position] = IN
        if sum(s == IN for s in slot.states) == slot.k and not slot.frozen and not slot.closed:
            self.freeze(slot, cycle)

    def freeze(self, slot, cycle):
        slot.frozen = True
        if all(slot.states[p] == IN for p in range(slot.k)):
            self.events["BLOCKS_COMPLETE"] += 1
            self.finish(slot)
            return
        self.events["BLOCKS_FAST"] += 1
        self.send_job(slot, cycle, slow=False)

    def timers(self, cycle):
        for slot in list(self.slots):
            if slot is None or slot.frozen or slot.closed:
                continue
            due = [slot.taken + self.timeout]
            if slot.index in self.settle_due:
                due.append(self.settle_due[slot.index])
            if cycle >= min(due):
                self.close(slot, min(due))

    def close(self, slot, cycle):
        slot.closed = True
        self.settle_due.pop(slot.index, None)
        n_in = sum(s == IN for s in slot.states)
        suspects = sum(s == SUSPECT for s in slot.states)
        lost = slot.n - n_in - suspects
        if lost <= slot.n - slot.k:
            self.events["BLOCKS_SLOW"] += 1
            self.send_job(slot, cycle, slow=True)
        else:
            self.fails.append((cycle, slot.channel))
            self.finish(slot)

    def send_job(self, slot, cycle, slow):
        n, k = slot.n, slot.k
        if slow:
            erase = [p for p in range(n) if slot.states[p] not in (IN, SUSPECT)]
        else:
            erase = [p for p in range(n) if slot.states[p] != IN]
        suspects = [p for p in range(n) if slot.states[p] == SUSPECT]
        rebuild = [p for p in range(k) if p not in slot.skip and
                   (slot.states[p] == EMPTY or
                    (slot.states[p] == SUSPECT and p in slot.suspect_rows))]
        entered = [slot.rows[p] if slot.states[p] in (IN, SUSPECT) else None for p in range(n)]
        adding = {p: slot.rows[p] for p in range(n) if slot.states[p] == ADDING}
        slot.job = {"cycle": cycle, "channel": slot.channel, "block": slot.number, "n": n, "k": k,
                    "b": slot.b, "slow": slow, "erase": erase, "suspect": suspects,
                    "rebuild": rebuild, "sus_pos": list(slot.suspect_rows), "entered": entered,
                    "adding": adding}
        self.jobs.append(slot.job)

    def finish(self, slot):
        # A finish report of a block older than the channel's last finished block leaves the
        # record, so a later copy of the newer block is still discarded.
        state = self.channel(slot.channel)
        if state.last_finished is None or block_later(slot.number, state.last_finished):
            state.last_finished = slot.number
        self.slots[slot.index] = None
        self.settle_due.pop(slot.index, None)

    def chan_clear(self, channel, cycle):
        self.timers(cycle)
        self.channels[channel] = ChannelState()
        for slot in list(self.slots):
            if slot and slot.channel == channel and slot.job is None:
                self.slots[slot.index] = None
                self.settle_due.pop(slot.index, None)

    def clear(self, cycle):
        self.channels = {}
        self.slots = [None] * SLOTS
        self.settle_due = {}

    def slot_done(self, slot_index):
        slot = self.slots[slot_index]
        if slot is not None:
            self.finish(slot)
