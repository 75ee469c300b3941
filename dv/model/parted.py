# Frames over which the RTL's and the model's timing loops have parted

import os

import numpy as np

from . import frames, scenario
from .outputs import error_bound, frame_esn0
from .scenario import MOD_ORDER

# On-time instants further apart than this fraction of a symbol part the loops
PARTED_TIMING = 0.1


def session_sps(meta, number, session):
    """Nominal samples per symbol of one session, from the scenario at its start."""
    info = meta["channels"][str(number)]
    scen = scenario.load(meta["scenario"])
    access = meta["channels"][str(number)]["sessions"][session].get("access")
    if access is None:
        return info["sps"]
    return scen.channel_at(number, int(access)).sps


def instant_gaps(directory, meta, number):
    """Per session of one channel: symbol numbers met by both and the distance of
    the RTL's on-time instant from the model's there, in symbols. Raises ValueError
    when the run has no tracking probe trace."""
    # Import ber here, because it imports check, which imports this module
    from . import ber

    table = ber.read_track(directory)
    if table is None:
        raise ValueError("no tracking probe trace (track.txt), so parted loops cannot be judged")
    with np.load(os.path.join(directory, "traces.npz")) as data:
        traces = {key: data[key] for key in data.files if key.startswith(f"time_{number}_")}
    info = meta["channels"][str(number)]
    gaps = []
    for session in range(len(info["sessions"])):
        model_times = traces.get(f"time_{number}_{session}")
        sps = session_sps(meta, number, session)
        track = ber.rtl_track(table, number, session, meta, dict(info, sps=sps))
        if model_times is None or track is None:
            gaps.append((np.zeros(0, dtype=np.int64), np.zeros(0)))
            continue
        symbols, _, times, _ = track
        both = (symbols >= 0) & (symbols < len(model_times))
        distance = np.abs(times[both] - model_times[symbols[both]]) / sps

        # Refuse a session whose instants differ on most symbols, which would
        # exempt its frames for a fault of the probe or of the session count
        if len(distance) and float(np.median(distance)) > PARTED_TIMING:
            raise ValueError(f"ch {number} session {session}: median distance of the on-time instants "
                             f"{float(np.median(distance)):.3f} symbols, so the sessions do not line up")
        gaps.append((symbols[both], distance))
    return gaps


def parted_frames(gaps, m_symbol, m_session, model_by_frame):
    """Frames released by the model whose symbols include one where the instants
    lie more than PARTED_TIMING of a symbol apart, with that largest distance.
    Symbols that the probe did not see are left out, so they never part a frame."""
    parted = {}
    for frame, (start, stop) in model_by_frame.items():
        session = int(m_session[start])
        if session >= len(gaps) or not len(gaps[session][0]):
            continue
        symbols, distance = gaps[session]
        wanted = m_symbol[start:stop]
        index = np.minimum(np.searchsorted(symbols, wanted), len(symbols) - 1)
        seen = symbols[index] == wanted
        if np.any(seen) and float(np.max(distance[index[seen]])) > PARTED_TIMING:
            parted[frame] = float(np.max(distance[index[seen]]))
    return parted


def one_sided_frames(owner, model_by_frame, released):
    """Frames that only one of the RTL and the model released ahead of the first
    frame that both released in the same session, as (RTL only, model only). A
    session in which the two share no frame gives none, so its frames stay under
    the usual rules."""
    sessions = {}
    for frame in set(model_by_frame) | set(released):
        sessions.setdefault(owner.get(frame, 0), set()).add(frame)
    rtl_only, model_only = set(), set()
    for members in sessions.values():
        common = [frame for frame in members if frame in released and frame in model_by_frame]
        if not common:
            continue
        first = min(common)
        rtl_only |= {f for f in members if f < first and f in released and f not in model_by_frame}
        model_only |= {f for f in members if f < first and f in model_by_frame and f not in released}
    return rtl_only, model_only


def one_sided_reasons(rframes, llrs, mods, m_llr, model_by_frame, truth, rtl_only, model_only, m_beat):
    """A frame that only one side released must be the transmitted frame it is taken
    for, at the right rotation, and within the frame bound."""
    reasons = []
    for item in rframes:
        if item["frame"] in rtl_only:
            frame = item["frame"]
            e, n = frames.symbol_errors(truth, frame, llrs[item["start"]:item["stop"]], mods[item["start"]])
            limit = error_bound(n, MOD_ORDER[int(truth.frame_mod[frame])], frame_esn0(truth, frame))
            if e > limit:
                reasons.append(f"frame {frame}, released by the RTL only: {e} symbol errors in {n}, "
                               f"frame bound {limit:.1f}")
    for frame in sorted(model_only):
        start, stop = model_by_frame[frame]
        mod = truth.frame_mod[frame]
        found, score = frames.align(truth, m_llr[start:stop], mod, int(m_beat[start]))
        if found != frame:
            reasons.append(f"frame {frame}, released by the model only, matches transmitted frame {found} "
                           f"(score {score:.2f})")
            continue
        e, n = frames.symbol_errors(truth, frame, m_llr[start:stop], mod)
        limit = error_bound(n, MOD_ORDER[int(mod)], frame_esn0(truth, frame))
        if e > limit:
            reasons.append(f"frame {frame}, released by the model only: {e} symbol errors in {n}, "
                           f"frame bound {limit:.1f}")
    return reasons
