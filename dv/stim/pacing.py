CYCLE_UNITS = 125          # 1/36 byte times per 360 MHz cycle
BEAT_UNITS = 288
BYTE_UNITS = 36
GAP_UNITS = 720            # 20 byte times


def beats_of(size):
    return (size + 7) // 8


def line_schedule(frames, go_cycle, blocked=()):
    """Beat cycles of each frame of one line, for (earliest, size) pairs in send order.

    No beat is taken in a blocked cycle range [start, end), and a beat that waits moves
    the wire time of the rest of the line.
    """
    out = []
    wire_end = None
    for earliest, size in frames:
        start = max(earliest, go_cycle + 1) * CYCLE_UNITS
        if wire_end is not None:
            start = max(start, wire_end + GAP_UNITS)
        beat_start = start
        cycles = []
        for j in range(beats_of(size)):
            cycle = -(-beat_start // CYCLE_UNITS)
            moved = False
            while any(low <= cycle < high for low, high in blocked):
                cycle += 1
                moved = True
            if moved:
                beat_start = cycle * CYCLE_UNITS
            cycles.append(cycle)
            if j < beats_of(size) - 1:
                beat_start += BEAT_UNITS
        wire_end = beat_start + BYTE_UNITS * (size - 8 * (beats_of(size) - 1))
        out.append(cycles)
    return out
