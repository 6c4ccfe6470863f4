from hold import HoldCheck, PARKED_RUNS_PER_CHANNEL, RANGES_PER_CHANNEL


def every_other(last, holes):
    """Positions beyond the last delivered one with this many one-message holes."""
    return {last + 2 * i for i in range(1, holes + 1)}


def test_hole_count_starts_at_the_last_delivered_message():
    assert HoldCheck.hole_count(set(), 9) == 0
    assert HoldCheck.hole_count({10, 11}, 9) == 0
    assert HoldCheck.hole_count({11, 12, 14}, 9) == 2
    assert HoldCheck.hole_count({11, 12, 14}, None) == 1


def test_parked_runs_lie_beyond_the_fourth_hole():
    positions = every_other(0, RANGES_PER_CHANNEL) | {20, 21, 23}
    assert HoldCheck.parked_runs(positions, 0) == [(20, 22), (23, 24)]
    assert HoldCheck.parked_runs(every_other(0, RANGES_PER_CHANNEL), 0) == []


def test_channel_keeps_packets_across_sixty_four_holes():
    limit = RANGES_PER_CHANNEL + PARKED_RUNS_PER_CHANNEL
    assert limit == 64
    kept = every_other(0, limit)
    assert HoldCheck.hole_count(kept, 0) == limit
    assert len(HoldCheck.parked_runs(kept, 0)) == PARKED_RUNS_PER_CHANNEL
    assert HoldCheck.hole_count(kept | {2 * limit + 2}, 0) == limit + 1
    assert HoldCheck.hole_count(kept | {2 * limit + 1}, 0) == limit
