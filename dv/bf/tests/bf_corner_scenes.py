"""Top-level scenes of requests that meet in one cycle, placed from the model's event log."""

import bf_model as bm

FRAME = 960
COMMIT_CYCLES = bm.GEN_CYCLES
FULL_GROUP = bm.BEAMS

CTRL = bm.REG_CTRL
COMMIT = bm.REG_COMMIT
STATUS = bm.REG_STATUS
BEAM_MASK = bm.REG_BEAM_MASK
CHAN_MASK = bm.REG_CHAN_MASK
METER_SEQ = bm.REG_METER_SEQ

gen = None


def pass_start(last_beat):
    return last_beat + 17


def pass_after(s, cycle):
    """Planned pass start of the first complete frame whose last beat is after cycle."""
    return next(pass_start(a) for a in s.frame_last if a > cycle)


def takes(o):
    return [t for t, _ in o.log["takes"]]


def pass_record(o, start):
    return next((record for record in o.log["passes"] if record["start"] == start), None)


def next_placed(o, start):
    return next((record for record in o.log["passes"] if record["start"] > start
                 and record["placed"]), None)


def marks_next_group(o, start):
    """The pass in start leaves its group unmarked and the next placed group carries the mark."""
    record = pass_record(o, start)
    later = next_placed(o, start)
    own = record is None or not record["placed"] or record["user"] == 0
    return record is not None and own and later is not None and later["user"] == 1


def group_output(o, start, mask=0xFF):
    cycles = {beat[0] for beat in o.beats}
    return all(start + bm.FIFO_OFFSET + 1 + bm.BEAM_SPACING * b in cycles
               for b in range(bm.BEAMS) if (mask >> b) & 1)


def responses_as_planned(planned):
    """planned: (access index, completion cycle, pslverr or None, read value or None)."""
    def check(o):
        for index, cycle, error, value in planned:
            complete, data, slverr = o.apb[index]
            if complete != cycle:
                return False
            if error is not None and slverr != int(error):
                return False
            if value is not None and data != value:
                return False
        return True
    return check


# swap against a pass start and against shadow writes

def scene_meet_swap(s, delta):
    """Shadow writes with their access phase in S + delta, at four swaps."""
    s.stream(0, 16 * FRAME + 92 * FRAME)
    _, enable = s.bring_up(entries=gen.bearing_entries([0.0, 30.0]))
    refused = delta == 0
    planned = []

    def write_at(cycle, addr, data):
        s.write_in(cycle, addr, data)
        planned.append((len(s.apb) - 1, cycle, refused, None))

    # swap in the cycle a pass would start
    meet = pass_after(s, max(s.apb_free, enable + 2 * FRAME) + COMMIT_CYCLES + 400)
    s.program(gen.bearing_entries([-20.0, 45.0, 10.0]), at=meet - COMMIT_CYCLES - 400)
    s.write_in(meet - COMMIT_CYCLES, COMMIT, 1)
    write_at(meet + delta, BEAM_MASK, 0x7E)

    # swap held back by a pass to P + 512
    held = pass_after(s, s.apb_free + COMMIT_CYCLES)
    s.write_in(held + 100 - COMMIT_CYCLES, COMMIT, 1)
    delayed = held + bm.PASS_RUN
    write_at(delayed + delta, gen.steer(2, 3), bm.steer_value(1500, 0x0C00))

    # swaps between passes, in c + 14,400
    quiet = pass_after(s, s.apb_free + COMMIT_CYCLES) + 700
    s.write_in(quiet - COMMIT_CYCLES, COMMIT, 1)
    write_at(quiet + delta, CHAN_MASK, 0xF7FF)
    last = pass_after(s, s.apb_free + COMMIT_CYCLES) + 800
    s.write_in(last - COMMIT_CYCLES, COMMIT, 1)
    write_at(last + delta, COMMIT, 1)
    s.read_in(last + 4, STATUS)
    planned.append((len(s.apb) - 1, last + 4, False, 0x2 | delta))

    # shadow values after the writes
    s.read(BEAM_MASK, at=last + 100)
    s.read(CHAN_MASK)
    s.read(gen.steer(2, 3))
    s.read_all(at=last + COMMIT_CYCLES + 3 * FRAME)

    def first_after_marked(o):
        record = pass_record(o, meet + 1)
        return record is not None and record["user"] == 1

    def commits_after(o):
        return len([t for t in o.log["swaps"] if t > last + COMMIT_CYCLES]) == delta
    s.check(lambda o: meet in o.log["swaps"] and meet + 1 in takes(o) and meet not in takes(o),
            "the swap meets a pass start and the pass starts one cycle later")
    s.check(first_after_marked, "the first pass after the swap is marked")
    s.check(lambda o: held in takes(o) and delayed in o.log["swaps"], "the swap waits for a pass")
    s.check(lambda o: quiet in o.log["swaps"] and last in o.log["swaps"], "swaps in c + 14,400")
    s.check(commits_after, "a COMMIT in S + 1 swaps, one in S does not")
    s.check(responses_as_planned(planned), "the writes answered as planned")


# ENABLE cleared against a pass start

def scene_meet_enable_clear(s):
    s.stream(0, 16 * FRAME + 34 * FRAME)
    _, enable = s.bring_up()
    lasts = [t for t in s.frame_last if t > enable + 2 * FRAME]

    # cleared in the cycle of a pass start
    started = pass_start(lasts[0])
    s.write_in(started, CTRL, 0)
    s.read_in(started + 300, STATUS)
    s.enable(at=started + 600)

    # cleared in W + 15, one cycle before the pass would start
    missed = pass_start(lasts[4])
    s.write_in(missed - 1, CTRL, 0)
    s.read_in(missed + 2, STATUS)
    s.enable(at=missed + 600)
    s.read_counters(at=pass_start(lasts[8]))

    s.check(lambda o: started in takes(o) and group_output(o, started),
            "the pass in the clear cycle runs and its group is output")
    s.check(lambda o: missed - 16 in o.log["writes"] and not any(
        missed - 1 <= t <= missed + 600 for t in takes(o)), "the frame written in W + 15 is discarded")
    s.check(lambda o: not o.log["drops"] and not o.log["overruns"] and not o.log["frame_errors"],
            "nothing counted")


# frame buffers against the end of a line write, and marks against a pass start

def scene_meet_frames(s):
    _, enable = s.bring_up()
    start = s.stream(0, enable + 4 * FRAME)
    rounds = []
    for offset in (15, 16):
        # a frame whose pass runs while two more frames arrive
        first = s.frame(start)
        s.frame(first + 100)
        s.frame(first + 200)
        writes = [t for t in s.probe(first + 700).log["writes"] if t > pass_start(first)]
        if not writes:
            raise gen.SceneError("no line write after the running pass")
        write = writes[0]
        s.frame(write + offset)
        rounds.append(write)
        start = first + 4 * FRAME
    start = s.stream(start, start + 3 * FRAME)

    # a framing error whose event cycle is a pass start
    errored = s.frame(start)
    s.frame(errored + 12, fault=("early", 5))
    start = s.stream(errored + FRAME - 15, errored + 5 * FRAME)
    s.read_counters(at=start - FRAME)

    refused, accepted = rounds
    s.check(lambda o: o.log["overruns"] == [refused + 16],
            "the first beat in W + 15 is an overrun, the one in W + 16 is not")
    s.check(lambda o: [t for t in takes(o) if refused <= t < refused + 2000]
            == [refused + 16, refused + 544], "two frames taken in the overrun round")
    s.check(lambda o: [t for t in takes(o) if accepted <= t < accepted + 2000]
            == [accepted + 16, accepted + 544, accepted + 1072], "three frames taken after W + 16")
    s.check(lambda o: marks_next_group(o, refused + 16), "overrun in a pass start marks the next group")
    s.check(lambda o: pass_start(errored) in o.log["frame_errors"] and marks_next_group(
        o, pass_start(errored)), "framing error in a pass start marks the next group")


# output places against a pass start

def scene_meet_fifo(s):
    s.stream(0, 16 * FRAME + 36 * FRAME)
    _, enable = s.bring_up()
    lasts = [t for t in s.frame_last if t > enable + 2 * FRAME]

    # four groups held by a stall, released so that the oldest group's last beat is
    # accepted in the fifth pass start, then one cycle earlier
    starts = []
    for index, early in ((0, 0), (10, 1)):
        first = pass_start(lasts[index])
        start = pass_start(lasts[index + 4])
        s.stall(first + bm.FIFO_OFFSET - 4, start - FULL_GROUP - early)
        starts.append(start)
    s.read_counters(at=pass_start(lasts[20]))

    dropped, placed = starts

    def last_beat_in(o, cycle):
        return any(beat[0] == cycle and beat[4] for beat in o.beats)
    s.check(lambda o: dropped in o.log["drops"] and last_beat_in(o, dropped),
            "a pass start in the cycle of a last beat drops its group")
    s.check(lambda o: marks_next_group(o, dropped), "the drop marks the next group")
    s.check(lambda o: placed in takes(o) and placed not in o.log["drops"] and last_beat_in(o, placed - 1),
            "a pass start one cycle after the last beat finds a place")
    s.check(lambda o: len(o.log["drops"]) == 1, "one group dropped")


# meter reads against the latch

def scene_meet_meter(s):
    period = 600
    s.stream(0, 16 * FRAME + 80 * period, period=period)
    _, enable = s.bring_up(window=4)
    latches = s.probe(enable + 72 * period).log["latches"]
    if len(latches) < 4:
        raise gen.SceneError("fewer than four meter latches")
    first, second, third, fourth = latches[:4]
    planned = []

    def read_at(cycle, addr, value=None):
        s.read_in(cycle, addr)
        planned.append((len(s.apb) - 1, cycle, False, value))
        return len(s.apb) - 1

    read_at(first, METER_SEQ, 0)
    read_at(second + 1, METER_SEQ, 2)
    beam_reads = [read_at(third + delta, gen.meter_beam(2)) for delta in (-2, 0, 2)]
    chan_reads = [read_at(fourth + delta, gen.meter_chan(5)) for delta in (-2, 1)]
    s.read(METER_SEQ)

    def values(o, indices):
        return [o.apb[index][1] for index in indices]
    s.check(lambda o: o.log["latches"][:4] == latches[:4], "latches kept")
    s.check(responses_as_planned(planned), "METER_SEQ old in the latch cycle, new after")
    s.check(lambda o: values(o, beam_reads)[0] == values(o, beam_reads)[1]
            != values(o, beam_reads)[2], "a beam result old in the latch cycle")
    s.check(lambda o: values(o, chan_reads)[0] != values(o, chan_reads)[1],
            "a channel result new in the cycle after the latch")


# STEER reads against the generator's table fetches

def scene_meet_steer_read(s):
    s.stream(0, 16 * FRAME + 50 * FRAME)
    _, enable = s.bring_up(window=4)
    entries = gen.random_entries(s.rng, delay_max=16 * 256)
    s.program(entries, beam_mask=0xDF, chan_mask=0xFFFF, at=enable + 2 * FRAME)
    commit = s.commit()
    pair_cycles = 112
    reads = []

    # back-to-back reads cover every cycle, a gap after each pair slot moves the phase
    for offset in (1, 7001, 13901):
        s.idle_until(commit + offset)
        for _ in range(4):
            for _ in range(pair_cycles // (bm.STEER_READ_CYCLES + 1)):
                slot = (s.apb_free - commit) // pair_cycles
                index = (slot + int(s.rng.integers(-1, 2))) % (bm.BEAMS * bm.CHANNELS)
                reads.append((len(s.apb), index))
                s.read(bm.REG_STEER_BASE + 4 * index)
            s.idle_until(s.apb_free + 1)
    s.read(STATUS)
    s.read_all(at=commit + COMMIT_CYCLES + 20 * FRAME)

    def swap_after(o):
        return next((t for t in o.log["swaps"] if t > commit), None)

    def reads_pending(o):
        swap = swap_after(o)
        return swap is not None and all(commit < o.apb[index][0] <= swap
                                        and o.apb[index][1] == entries[entry]
                                        for index, entry in reads)

    def new_beams(o):
        swap = swap_after(o)
        after = [beat for beat in o.beats if swap is not None and beat[0] > swap + 75]
        return len(after) >= 7 * 16 and any(beat[1] != 0 for beat in after) and all(
            beat[2] != 5 for beat in after)
    s.check(reads_pending, "every STEER read answered while the commit is pending")
    s.check(new_beams, "groups of the generated set follow the swap")


def scenes(generator):
    """Scenes of this module for the generator, which passes itself in."""
    global gen
    gen = generator
    return {
        "meet_swap_in": lambda s: scene_meet_swap(s, 0),
        "meet_swap_after": lambda s: scene_meet_swap(s, 1),
        "meet_enable_clear": scene_meet_enable_clear,
        "meet_frames": scene_meet_frames,
        "meet_fifo": scene_meet_fifo,
        "meet_meter": scene_meet_meter,
        "meet_steer_read": scene_meet_steer_read,
    }
