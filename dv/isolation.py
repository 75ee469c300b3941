#!/usr/bin/env python3
# Channel isolation comparison

import argparse
import json
import os
import sys

import numpy as np


class CompareError(Exception):
    pass


def session_start(directory, channel):
    with open(os.path.join(directory, "meta.json")) as handle:
        meta = json.load(handle)
    sessions = meta["channels"].get(str(channel), {}).get("sessions", [])
    if len(sessions) != 1:
        raise CompareError(f"{directory}: ch {channel} has {len(sessions)} sessions, expected one")
    return sessions[0]["start_beat"]


def channel_samples(directory, channel):
    table = np.loadtxt(os.path.join(directory, "slots.txt"), dtype=np.int64, ndmin=2)
    mine = table[(table[:, 0] == 1) & (table[:, 1] == channel)]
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


def compare(mix_dir, alone_dir, channel):
    # check that both runs give the channel the same accepted samples
    starts = [session_start(d, channel) for d in (mix_dir, alone_dir)]
    if starts[0] != starts[1]:
        raise CompareError(f"sessions start at beat {starts[0]} in the mix and {starts[1]} alone")
    inputs = [channel_samples(d, channel)[starts[0]:] for d in (mix_dir, alone_dir)]
    if len(inputs[0]) != len(inputs[1]):
        raise CompareError(f"{len(inputs[0])} accepted beats in the mix, {len(inputs[1])} alone")
    if not np.array_equal(inputs[0], inputs[1]):
        first = int(np.flatnonzero(np.any(inputs[0] != inputs[1], axis=1))[0])
        raise CompareError(f"input samples differ from session beat {first}")
    print(f"isolation: ch {channel}, {len(inputs[0])} identical input beats from beat {starts[0]}",
          flush=True)

    # compare output beats in order, cycles ignored
    mix, alone = (channel_beats(d, channel) for d in (mix_dir, alone_dir))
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
    parser.add_argument("mix_dir")
    parser.add_argument("alone_dir")
    args = parser.parse_args(argv)
    try:
        compare(args.mix_dir, args.alone_dir, args.channel)
    except (CompareError, OSError, KeyError, ValueError) as error:
        print(f"isolation: FAIL: {error}")
        return 1
    print("isolation: PASS, output beats bit-identical")
    return 0


if __name__ == "__main__":
    sys.exit(main())
