#!/usr/bin/env python3
# Channel isolation comparison

import argparse
import json
import os
import sys

import numpy as np

from dv.model import schedule


class CompareError(Exception):
    pass


# New-session output needs a unique-word search and a verified frame first, so
# no beat of it can leave within this many cycles of the session's access.
QUIET_AFTER_ACCESS = 1024


def session(directory, channel, index=None):
    """Return the channel's session by index, or its only session."""
    with open(os.path.join(directory, "meta.json")) as handle:
        meta = json.load(handle)
    sessions = meta["channels"].get(str(channel), {}).get("sessions", [])
    if index is None:
        if len(sessions) != 1:
            raise CompareError(f"{directory}: ch {channel} has {len(sessions)} sessions, expected one")
        return sessions[0]
    if index >= len(sessions):
        raise CompareError(f"{directory}: ch {channel} has no session {index}")
    return sessions[index]


def channel_samples(directory, channel):
    """Samples of the channel's beats that the input rule keeps."""
    table = np.loadtxt(os.path.join(directory, "slots.txt"), dtype=np.int64, ndmin=2)
    owner = np.where(table[:, 0] == 1, table[:, 1], schedule.IDLE)
    mine = table[(owner == channel) & schedule.rule_accepted(owner)]
    return mine[:, 2:4]


def channel_beats(directory, channel):
    rows = []
    with open(os.path.join(directory, "out.txt")) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 8:
                raise CompareError(f"{directory}/out.txt: bad line {line.strip()!r}")
            if int(fields[1]) == channel:
                rows.append((int(fields[0]), tuple(int(f) for f in fields[2:])))
    return rows


def session_beats(directory, channel, start):
    """Return the channel's output beats of the session whose access cycle is
    start. At most one beat of the session before may still leave after it,
    the one that waited on the port."""
    if start is None:
        return channel_beats(directory, channel)
    beats = [beat for beat in channel_beats(directory, channel) if beat[0] > start]
    early = [beat for beat in beats if beat[0] < start + QUIET_AFTER_ACCESS]
    if len(early) > 1:
        raise CompareError(f"{len(early)} beats within {QUIET_AFTER_ACCESS} cycles of the access at {start}")
    return beats[len(early):]


def session_starts(directory, channel):
    with open(os.path.join(directory, "meta.json")) as handle:
        meta = json.load(handle)
    sessions = meta["channels"].get(str(channel), {}).get("sessions", [])
    return [item["start_beat"] for item in sessions]


def compare(mix_dir, alone_dir, channel, index=None, whole=False, alone_channel=None):
    # check that both runs give the channel the same accepted samples
    alone_channel = channel if alone_channel is None else alone_channel
    if whole:
        # every session of the channel, which must start at the same beats in both runs
        both = [session_starts(mix_dir, channel), session_starts(alone_dir, alone_channel)]
        if not both[0] or both[0] != both[1]:
            raise CompareError(f"sessions start at beats {both[0]} in the mix and {both[1]} alone")
        starts = [both[0][0], both[1][0]]
    else:
        sessions = [session(mix_dir, channel, index), session(alone_dir, alone_channel)]
        starts = [item["start_beat"] for item in sessions]
    if starts[0] != starts[1]:
        raise CompareError(f"sessions start at beat {starts[0]} in the mix and {starts[1]} alone")
    inputs = [channel_samples(mix_dir, channel)[starts[0]:],
              channel_samples(alone_dir, alone_channel)[starts[0]:]]
    if len(inputs[0]) != len(inputs[1]):
        raise CompareError(f"{len(inputs[0])} accepted beats in the mix, {len(inputs[1])} alone")
    if not np.array_equal(inputs[0], inputs[1]):
        first = int(np.flatnonzero(np.any(inputs[0] != inputs[1], axis=1))[0])
        raise CompareError(f"input samples differ from session beat {first}")
    against = "" if alone_channel == channel else f" and ch {alone_channel} alone"
    print(f"isolation: ch {channel}{against}, {len(inputs[0])} identical input beats from beat {starts[0]}",
          flush=True)

    # compare output beats in order, cycles ignored
    if index is None or whole:
        mix = channel_beats(mix_dir, channel)
    else:
        mix = session_beats(mix_dir, channel, sessions[0]["access"])
    alone = channel_beats(alone_dir, alone_channel)
    frames = sum(1 for _, fields in alone if fields[4] == 1)
    print(f"isolation: {len(mix)} output beats in the mix, {len(alone)} alone, "
          f"{frames} frame starts alone", flush=True)
    if frames == 0:
        raise CompareError("the channel released no frame alone, so nothing was compared")
    for index, ((mix_cycle, mix_fields), (alone_cycle, alone_fields)) in enumerate(zip(mix, alone)):
        if mix_fields != alone_fields:
            raise CompareError(f"output symbol {index} differs: mix cycle {mix_cycle} {mix_fields}, "
                               f"alone cycle {alone_cycle} {alone_fields} "
                               f"(fields llr0 llr1 llr2 mod sof slip)")
    if len(mix) != len(alone):
        raise CompareError(f"the first {min(len(mix), len(alone))} symbols agree, then one run "
                           f"stops: {len(mix)} in the mix, {len(alone)} alone")


def main(argv=None):
    parser = argparse.ArgumentParser(description="Compare one channel's output in a mix and alone")
    parser.add_argument("--channel", type=int, required=True)
    parser.add_argument("--alone-channel", type=int, default=None,
                        help="channel of the alone run that sends the same samples, if not the same "
                             "number")
    parser.add_argument("--session", type=int, default=None,
                        help="session of the channel in the mix run to compare, from 0")
    parser.add_argument("mix_dir")
    parser.add_argument("alone_dir")
    parser.add_argument("--whole", action="store_true",
                        help="compare every session of the channel, which must start at the same "
                             "beats in both runs")
    args = parser.parse_args(argv)
    try:
        compare(args.mix_dir, args.alone_dir, args.channel, args.session, args.whole, args.alone_channel)
    except (CompareError, OSError, KeyError, ValueError) as error:
        print(f"isolation: FAIL: {error}")
        return 1
    print("isolation: PASS, output beats bit-identical")
    return 0


if __name__ == "__main__":
    sys.exit(main())
