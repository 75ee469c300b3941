# Sessions and switch posts of several channels in consecutive cycles

# A crowd is at least this many channels in consecutive cycles
CROWD = 7


def longest_run(cycles):
    """Length of the longest run of consecutive cycles."""
    best = run = 0
    previous = None
    for cycle in sorted(set(cycles)):
        run = run + 1 if previous is not None and cycle == previous + 1 else 1
        best = max(best, run)
        previous = cycle
    return best


def checks(run):
    """Fail the generation when the model no longer places the switch beats and the
    beats that the switch posts come from in consecutive cycles. The test adds no
    APB line."""
    switches, posts = [], []
    for number, sessions in run["sessions"].items():
        beats = run["beats"][number]
        for session in sessions:
            if session.restart_beat is None:
                continue
            switches.append(int(beats[session.start + session.restart_beat]))
            for _, _, post_beat in session.commits_applied:
                posts.append(int(beats[session.start + post_beat]))
    for name, cycles in (("switch beats", switches), ("post beats", posts)):
        length = longest_run(cycles)
        print(f"crowd_checks: {len(cycles)} {name}, at most {length} in consecutive cycles", flush=True)
        if length < CROWD:
            raise ValueError(f"the model places at most {length} {name} in consecutive cycles, "
                             f"the test needs {CROWD}")
    return []
