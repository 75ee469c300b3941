# RTL output check against the model and theory

import argparse
import json
import math
import os
import sys

import numpy as np

from . import frames, noise_reads, scenario, theory
from .cuts import check_cuts, predict_cuts
from .faults import FLIP_EVERY, TAIL_CUT, corruptions, cut_tail, flip_model_signs, flip_signs
from .outputs import (THEORY_MARGIN_DB, error_bound, frame_esn0, load_model, load_truth,  # noqa: F401
                      prefix_reasons, read_apb_reads, read_rtl, rtl_frames, used_fields)
from .parted import PARTED_TIMING, instant_gaps, one_sided_frames, one_sided_reasons, parted_frames
from .scenario import MOD_ORDER
from .registers import CHANNEL_BASE, CHANNEL_STRIDE, DROP_FRAMES, DROP_SYMBOLS, FREQ, FREQ_UNIT, STATUS

AGREEMENT_MIN = 0.995
AGREEMENT_ESN0 = 10.0
LLR_DIFF_MAX = 3.0
# Per-frame bound of --frame-llr. A frame demapped with the other LLR_SHIFT differs
# by 10 steps or more, and single frames of passing runs reach about 5.
FRAME_LLR_DIFF_MAX = 6.0
FIRST_FRAME_SLACK = 2
STALL_MARGIN = 2000
FIFO_DEPTH = 16
STATE_NAMES = ("SEARCH", "VERIFY", "LOCK", "state 3")
CARRIER_MODES = ("frequency", "phase acquisition", "phase tracking", "hold")


class CheckError(Exception):
    pass


def slip_frames(truth):
    """Frames whose first payload symbol must carry the slip flag: each carrier
    jump is caught at the first unique word that ends after it."""
    ends = truth.frame_start + truth.frame_uw - 1
    return {int(np.searchsorted(ends, symbol)) for symbol, _ in truth.jumps}


def payload_esn0(truth, frame):
    """Lowest Es/N0 over the payload of a frame, so that a unique word wiped by a
    dip does not loosen the bound of the payload behind it."""
    first = int(truth.frame_start[frame] + truth.frame_uw[frame])
    last = min(int(truth.frame_start[frame] + truth.frame_len[frame]), len(truth.centres))
    beats = np.clip(truth.centres[first:last].astype(np.int64), 0, len(truth.esn0) - 1)
    return float(np.min(truth.esn0[beats])) if len(beats) else frame_esn0(truth, frame)


def check_frames(number, truth, beats, rtl, model, slips_checked, frame_bound, first_frame, skip=()):
    """Per-frame error bound and slip flags of one channel. Frames that overlap a
    settling window of skip are left out of the bound."""
    reasons = []
    info = {}
    mine = rtl[rtl[:, 1] == number]
    llrs, mods, sofs, slips, cycles = mine[:, 2:5], mine[:, 5], mine[:, 6], mine[:, 7], mine[:, 0]
    rframes, _ = rtl_frames(truth, beats, llrs, mods, sofs, cycles)

    # error bursts within one frame
    frame_errors = []
    for item in rframes:
        frame = item["frame"]
        if frame < 0:
            continue
        if any(cycles[item["start"]] <= end and cycles[item["stop"] - 1] >= first for first, end in skip):
            continue
        e, n = frames.symbol_errors(truth, frame, llrs[item["start"]:item["stop"]], mods[item["start"]])
        order = MOD_ORDER[int(truth.frame_mod[frame])]
        frame_errors.append((frame, e, n, error_bound(n, order, payload_esn0(truth, frame))))
    if frame_errors:
        info["first_frame"] = frame_errors[0]
        info["worst_frame"] = max(frame_errors, key=lambda row: row[1] - row[3])
    if first_frame and frame_errors and frame_errors[0][1] > frame_errors[0][3]:
        frame, e, n, limit = frame_errors[0]
        reasons.append(f"first frame {frame}: {e} symbol errors in {n}, frame bound {limit:.1f}")
    bursts = [row for row in frame_errors if row[1] > row[3]]
    if frame_bound and bursts:
        frame, e, n, limit = bursts[0]
        reasons.append(f"{len(bursts)} frames above the frame bound, first frame {frame} with {e} "
                       f"symbol errors in {n}, bound {limit:.1f}")
    if not slips_checked:
        return info, reasons

    # slip flags of the RTL and the model against the carrier jumps
    stray = np.flatnonzero((slips == 1) & (sofs == 0))
    if len(stray):
        reasons.append(f"{len(stray)} slip flags on symbols that start no frame, first at output "
                       f"symbol {stray[0]}")
    select = model["ch"] == number
    m_frame, m_sof, m_slip = model["tx_frame"][select], model["sof"][select], model["slip"][select]
    model_flagged = {int(m_frame[i]) for i in np.flatnonzero((m_sof == 1) & (m_slip == 1))}
    model_frames = {int(m_frame[i]) for i in np.flatnonzero(m_sof == 1) if m_frame[i] >= 0}
    rtl_flagged = {item["frame"] for item in rframes if item["frame"] >= 0 and slips[item["start"]]}
    rtl_first = next((item["frame"] for item in rframes if item["frame"] >= 0), None)
    expected = slip_frames(truth)
    firsts = [first for first in (rtl_first, min(model_frames, default=None)) if first is not None]
    unchecked = sorted(f for f in expected if not firsts or f < max(firsts))
    if unchecked:
        reasons.append(f"slip flags expected on frames {unchecked}, before the first frame that both "
                       f"released, so those slips are not checked")
    if rtl_flagged != expected:
        reasons.append(f"RTL slip flags on frames {sorted(rtl_flagged)}, expected {sorted(expected)}")
    if model_flagged != expected:
        reasons.append(f"model slip flags on frames {sorted(model_flagged)}, expected {sorted(expected)}")
    info["slip_frames"] = sorted(rtl_flagged)
    info["jumps"] = [int(symbol) for symbol, _ in truth.jumps]
    return info, reasons


def shifted_text(match):
    if match is None:
        return ""
    frame, shift, score = match
    return f", but matches frame {frame} shifted by {shift:+d} symbols ({score:.2f})"


def flushed_frames_of(model_by_frame, sessions, m_session):
    """Last frame of each session that a restart or commit ended."""
    flushed = set()
    for index, session in enumerate(sessions):
        # A restart flushes what is still in the pipeline and the output FIFO,
        # so the frame in flight may end early or be missing.
        if session.get("ended_by") in ("restart", "commit", "reset"):
            frames_of_session = [f for f, (start, _) in model_by_frame.items()
                                 if m_session[start] == index]
            if frames_of_session:
                flushed.add(max(frames_of_session))
    return flushed


def check_stall(rframes, llrs, m_llr, m_cycle, model_by_frame, truth, rtl_first, flushed, stalls,
                overflow):
    """Frames delivered around stalled outputs: each one a clean start of the model's
    frame, every frame away from a stall in full, and losses only on overflowing channels.
    On an overflowing channel the frames lost at one stall must be consecutive, and only
    the first of them may keep a prefix, because the FIFO drops up to the next frame start."""
    reasons = prefix_reasons(rframes, llrs, m_llr, model_by_frame, truth)
    got = {f["frame"]: f["stop"] - f["start"] for f in rframes if f["frame"] >= 0}
    order = sorted(model_by_frame)
    lost_at = [[] for _ in stalls]
    short = []
    for frame in order:
        start, stop = model_by_frame[frame]
        if rtl_first is None or frame < rtl_first or frame in flushed:
            continue
        if got.get(frame, 0) == stop - start:
            continue
        near = [index for index, (first, end) in enumerate(stalls)
                if m_cycle[start] <= end + STALL_MARGIN and m_cycle[stop - 1] >= first - STALL_MARGIN]
        if near and overflow:
            lost_at[near[0]].append(frame)
        else:
            short.append((frame, stop - start, got.get(frame, 0), bool(near)))
    if short:
        frame, want, have, near = short[0]
        where = "at a stall on a channel that must not overflow" if near else "away from the stalls"
        reasons.append(f"{len(short)} frames not delivered in full {where}, first frame {frame} "
                       f"with {have} of {want} symbols")

    # the cut pattern at each stall
    for (first, end), lost in zip(stalls, lost_at):
        if overflow and not lost:
            reasons.append(f"no frame lost at the stall {first}-{end}, so the output FIFO never overflowed")
        for previous, frame in zip(lost, lost[1:]):
            if order.index(frame) != order.index(previous) + 1:
                reasons.append(f"stall {first}-{end}: frame {frame} lost after whole frames that "
                               f"followed the lost frame {previous}")
            elif got.get(frame, 0):
                reasons.append(f"stall {first}-{end}: frame {frame} keeps {got[frame]} symbols after "
                               f"the cut frame {previous}, so the drop did not run to its frame start")
    return reasons, sum(len(lost) for lost in lost_at)


def drop_totals(model_by_frame, got, rtl_first, flushed, m_cycle, sessions, m_session, stalls, latency):
    """Dropped frames and symbols that the output shows against the model, as
    (frames low, frames high, symbols low, symbols high). A frame that a restart
    ends loses its FIFO contents, counted as dropped, and the symbols still in the
    pipeline, which are not counted, so its share is a range."""
    frames_low = frames_high = symbols_low = symbols_high = 0
    for frame, (start, stop) in sorted(model_by_frame.items()):
        if rtl_first is None or frame < rtl_first:
            continue
        missing = stop - start - got.get(frame, 0)
        if missing <= 0:
            continue
        if frame not in flushed:
            frames_low += 1
            frames_high += 1
            symbols_low += missing
            symbols_high += missing
            continue

        # a restart ends this frame's session; the symbols of its last latency cycles may be in the pipeline
        access = sessions[int(m_session[start]) + 1]["access"] if int(m_session[start]) + 1 < len(sessions) \
            else None
        if access is None:
            frames_high += 1
            symbols_high += missing
            continue
        cycles = m_cycle[start:stop]
        in_pipe = int(np.sum(cycles > access - latency))
        symbols_low += max(missing - in_pipe, 0)
        symbols_high += missing

        # an overflow is certain when more symbols reach the stalled output than the FIFO and port hold
        certain = any(int(np.sum((cycles >= first) & (cycles < min(end, access - latency))))
                      > FIFO_DEPTH + 1 for first, end in stalls if first <= access)
        frames_high += 1
        if certain:
            frames_low += 1
    return frames_low, frames_high, symbols_low, symbols_high


def output_latency(cycles, m_cycle_frames, stalls):
    """Longest delay from the model's release cycle to the port, over symbols that
    left away from every stall, which bounds the delay into the output FIFO."""
    latency = 0
    for rtl_cycle, model_cycle in m_cycle_frames:
        if any(first - STALL_MARGIN <= rtl_cycle <= end + STALL_MARGIN for first, end in stalls):
            continue
        latency = max(latency, rtl_cycle - model_cycle)
    return latency


def session_firsts(truth, meta, model_by_frame, m_session, released):
    """Per session of the channel: (model's first frame, RTL's first frame), either None.
    A transmitted frame belongs to the session in which its first symbol arrives."""
    starts = [session["start_beat"] for session in meta["sessions"]]
    if not starts:
        return [], {}

    def session_of(frame):
        centre = truth.centres[min(int(truth.frame_start[frame]), len(truth.centres) - 1)]
        return max(int(np.searchsorted(starts, centre, side="right")) - 1, 0)

    firsts = [[None, None] for _ in starts]
    for frame, (start, _) in sorted(model_by_frame.items()):
        index = int(m_session[start])
        if firsts[index][0] is None:
            firsts[index][0] = frame
    for frame in sorted(released):
        index = session_of(frame)
        if firsts[index][1] is None:
            firsts[index][1] = frame
    owner = {frame: session_of(frame) for frame in set(model_by_frame) | set(released)}
    return [tuple(pair) for pair in firsts], owner


def lock_delay(truth, meta, frame, session=0):
    """Symbols from the start of a session to the end of the unique word of frame."""
    start_beat = meta["sessions"][session]["start_beat"]
    uw_end = int(truth.frame_start[frame] + truth.frame_uw[frame] - 1)
    return (truth.centres[min(uw_end, len(truth.centres) - 1)] - start_beat) / meta["sps"]


def withheld_frames(truth, meta, model_first, model_lock, session=0):
    """Frames between the model's lock word and the word before its first released frame."""
    if model_first is None or model_lock is None or model_first < 1:
        return 0
    candidates = range(max(model_first - 16, 0), model_first)
    lock_frame = min(candidates, key=lambda frame: abs(lock_delay(truth, meta, frame, session) - model_lock))
    return model_first - 1 - lock_frame


def check_channel(number, truth, beats, rtl, model, meta, allow_drops=False, delivery=False,
                  stall=None, overflow=False, lock_by=None, ser_skip=(), drops=None,
                  frame_llr=False, cut_prediction=None, parted_gaps=None, parted_acquisition=False,
                  every_session=False):
    reasons = []
    info = {}

    # split both outputs into frames
    mine = rtl[rtl[:, 1] == number]
    llrs, mods, sofs, slips, cycles = mine[:, 2:5], mine[:, 5], mine[:, 6], mine[:, 7], mine[:, 0]
    rframes, lead = rtl_frames(truth, beats, llrs, mods, sofs, cycles)
    if lead:
        reasons.append(f"{lead} symbols before the first frame start")

    select = model["ch"] == number
    m_llr = np.stack([model["llr0"][select], model["llr1"][select], model["llr2"][select]], axis=1)
    m_frame = model["tx_frame"][select]
    m_sof = model["sof"][select]
    model_spans, _ = frames.split_frames(m_sof)
    model_by_frame = {}
    for start, stop in model_spans:
        if m_frame[start] >= 0:
            model_by_frame[int(m_frame[start])] = (start, stop)

    # order, alignment and modulation
    previous = -1
    for item in rframes:
        frame = item["frame"]
        if frame < 0:
            shifted = frames.shifted_match(truth, llrs[item["start"]:item["stop"]], mods[item["start"]],
                                           item["beat"])
            reasons.append(f"frame at output symbol {item['start']} matches no transmitted frame "
                           f"(best {item['score']:.2f})" + shifted_text(shifted))
            continue
        if frame <= previous:
            reasons.append(f"frame {frame} after frame {previous}: order broken or duplicated")
        previous = frame
        if np.any(mods[item["start"]:item["stop"]] != truth.frame_mod[frame]):
            reasons.append(f"frame {frame}: modulation field differs from the transmitted one")
        payload = truth.frame_len[frame] - truth.frame_uw[frame]
        if item["stop"] - item["start"] > payload:
            reasons.append(f"frame {frame}: {item['stop'] - item['start']} symbols, payload is {payload}")

    # first frames of every session, where the RTL may start up to two frames after the model
    released = {f["frame"] for f in rframes if f["frame"] >= 0}
    firsts, owner = session_firsts(truth, meta, model_by_frame, model["session"][select], released)

    def before_first(frame):
        """A model frame ahead of the RTL's first frame of its session."""
        rtl_session_first = firsts[owner[frame]][1] if frame in owner else None
        return rtl_session_first is not None and frame < rtl_session_first

    # frames released by one side only while the acquisitions part, judged against
    # the transmitted frames instead of the other side
    rtl_only, model_only = set(), set()
    if parted_acquisition:
        rtl_only, model_only = one_sided_frames(owner, model_by_frame, released)
        info["one_sided"] = (sorted(rtl_only), sorted(model_only))
        reasons += one_sided_reasons(rframes, llrs, mods, m_llr, model_by_frame, truth, rtl_only,
                                     model_only, model["beat"][select])
        if lock_by is None:
            reasons.append("the rule for parted acquisitions needs a lock bound (--lock-by)")

    # frames the model released inside the RTL's span must all be there, except the
    # last frame of a session that a restart may flush whole
    flushed_frames = flushed_frames_of(model_by_frame, meta["sessions"], model["session"][select])
    if released and not allow_drops:
        missing = [f for f in model_by_frame if min(released) < f < max(released) and f not in released
                   and not before_first(f) and f not in model_only and f not in flushed_frames]
        if missing:
            reasons.append(f"{len(missing)} frames released by the model missing, first {missing[0]}")

    # frames the RTL released and the model did not, allowed only just before a
    # model session's first frame, where the two may lock a frame apart
    extra = [f for f in sorted(released) if f not in model_by_frame and f not in rtl_only
             and not any(f + step in model_by_frame for step in range(1, FIRST_FRAME_SLACK + 1))]
    if extra:
        reasons.append(f"{len(extra)} frames released by the RTL and not by the model, first {extra[0]}")

    # symbol errors against theory
    errors = symbols = 0
    bound_lambda = 0.0
    skipped = 0
    for item in rframes:
        start, stop, frame = item["start"], item["stop"], item["frame"]
        if frame < 0:
            errors += stop - start
            symbols += stop - start
            continue

        # leave out frames that overlap a stated settling window
        if any(cycles[start] <= end and cycles[stop - 1] >= first for first, end in ser_skip):
            skipped += 1
            continue
        e, n = frames.symbol_errors(truth, frame, llrs[start:stop], mods[start])
        errors += e
        symbols += n
        order = MOD_ORDER[int(truth.frame_mod[frame])]
        bound_lambda += n * theory.ser(order, frame_esn0(truth, frame) - THEORY_MARGIN_DB)
    bound = bound_lambda + 3 * math.sqrt(bound_lambda) + 3
    info.update(frames=len(rframes), symbols=symbols, errors=errors, bound=bound,
                model_frames=len(model_spans), ser_skipped=skipped)
    if errors > bound:
        reasons.append(f"{errors} symbol errors in {symbols} symbols, bound {bound:.1f}")

    # first released frame
    model_first = min(model_by_frame) if model_by_frame else None
    rtl_first = next((f["frame"] for f in rframes if f["frame"] >= 0), None)
    info.update(model_first=model_first, rtl_first=rtl_first)
    info["session_firsts"] = firsts
    if not firsts:
        firsts = [(model_first, rtl_first)]
    for index, (model_session_first, rtl_session_first) in enumerate(firsts):
        if model_session_first is not None and rtl_session_first is None:
            reasons.append(f"session {index}: model released frames from {model_session_first}, RTL none")
        elif model_session_first is None and rtl_session_first is not None:
            reasons.append(f"session {index}: RTL released frame {rtl_session_first}, model none")
        elif model_session_first is not None and not parted_acquisition \
                and abs(rtl_session_first - model_session_first) > FIRST_FRAME_SLACK:
            reasons.append(f"session {index}: first frame {rtl_session_first}, model {model_session_first}")

    # lock within the bound, for the RTL from the unique word before its first frame,
    # in the first session or in each
    if lock_by is not None:
        if every_session:
            judged = [(index, pair[0], pair[1]) for index, pair in enumerate(firsts)]
        else:
            judged = [(0, model_first, rtl_first)]
        info["rtl_locks"] = []
        for index, session_model_first, session_rtl_first in judged:
            where = f"session {index}: " if every_session else ""
            session = meta["sessions"][index] if index < len(meta["sessions"]) else None
            model_lock = session["lock_symbol"] if session else None
            if model_lock is None or model_lock > lock_by:
                reasons.append(f"{where}model lock at symbol {model_lock}, bound {lock_by}")
            if session_rtl_first is None or session_rtl_first < 1 or session is None:
                reasons.append(f"{where}RTL lock not seen, bound {lock_by}")
                continue

            # the handover withholds frames after the lock word, as many in the RTL as in
            # the model, so step back from the first frame by the model's own count
            withheld = withheld_frames(truth, meta, session_model_first, model_lock, index)
            delay = lock_delay(truth, meta, max(session_rtl_first - 1 - withheld, 0), index)
            info["rtl_locks"].append((index, delay, model_lock))
            if index == 0:
                info["rtl_lock"] = delay
                info["withheld_after_lock"] = withheld
            if delay > lock_by:
                reasons.append(f"{where}RTL lock about symbol {delay:.0f}, bound {lock_by}")

    # frames around a stalled output
    if stall is not None:
        stall_reasons, lost = check_stall(rframes, llrs, m_llr, model["cycle"][select], model_by_frame,
                                          truth, rtl_first, flushed_frames, stall, overflow)
        reasons += stall_reasons
        info["lost_at_stall"] = lost

    # frames cut by the output FIFOs under the TREADY pattern
    if cut_prediction is not None:
        cut_reasons, info["cuts"] = check_cuts(number, rframes, llrs, m_llr, model_by_frame, truth,
                                               rtl_first, cut_prediction)
        reasons += cut_reasons

    # DROP_FRAMES and DROP_SYMBOLS read at the end against the frames the output lacks
    if drops is not None:
        m_cycle = model["cycle"][select]
        got = {f["frame"]: f["stop"] - f["start"] for f in rframes if f["frame"] >= 0}
        pairs = []
        for item in rframes:
            if item["frame"] in model_by_frame and item["frame"] not in flushed_frames:
                m_start, m_stop = model_by_frame[item["frame"]]
                length = min(item["stop"] - item["start"], m_stop - m_start)
                pairs += zip(cycles[item["start"]:item["start"] + length], m_cycle[m_start:m_start + length])
        latency = output_latency(cycles, pairs, stall or [])
        low_f, high_f, low_s, high_s = drop_totals(model_by_frame, got, rtl_first, flushed_frames, m_cycle,
                                                   meta["sessions"], model["session"][select], stall or [],
                                                   latency)
        info.update(drop_frames=(low_f, high_f), drop_symbols=(low_s, high_s), latency=latency)
        if drops == "missing":
            reasons.append("DROP_FRAMES or DROP_SYMBOLS not read")
        else:
            read_frames, read_symbols = drops
            info["drop_read"] = drops
            if not low_f <= read_frames <= high_f:
                reasons.append(f"DROP_FRAMES {read_frames}, the output lacks "
                               f"{low_f if low_f == high_f else f'{low_f} to {high_f}'} frames")
            if not low_s <= read_symbols <= high_s:
                reasons.append(f"DROP_SYMBOLS {read_symbols}, the output lacks "
                               f"{low_s if low_s == high_s else f'{low_s} to {high_s}'} symbols")

    # every symbol the model released from the RTL's first frame on
    if delivery:
        rtl_count = {f["frame"]: f["stop"] - f["start"] for f in rframes if f["frame"] >= 0}
        expected = delivered = flushed = 0
        short = []
        for frame, (start, stop) in sorted(model_by_frame.items()):
            if rtl_first is None or frame < rtl_first or before_first(frame) or frame in model_only:
                continue
            got = rtl_count.get(frame, 0)
            if frame in flushed_frames and got <= stop - start:
                flushed += stop - start - got
                expected += got
                delivered += got
                continue
            expected += stop - start
            delivered += min(got, stop - start)
            if got != stop - start:
                short.append((frame, stop - start, got))
        info.update(expected=expected, delivered=delivered, flushed=flushed)
        if short:
            frame, want, got = short[0]
            reasons.append(f"{len(short)} frames not delivered in full, first frame {frame} "
                           f"with {got} of {want} symbols")

    # frames over which the timing loops have parted, judged without the LLR distance
    parted = {}
    if parted_gaps is not None:
        parted = parted_frames(parted_gaps, model["symbol"][select], model["session"][select],
                               model_by_frame)
        info["parted"] = parted

    # agreement with the model over frames both released in full
    agree = total = 0
    diff_sum = diff_count = 0
    low_esn0 = False
    stretch = {"agree": 0, "total": 0, "errors": 0, "symbols": 0, "lambda": 0.0, "low_esn0": False}
    for item in rframes:
        frame = item["frame"]
        if frame < 0 or frame not in model_by_frame:
            continue
        m_start, m_stop = model_by_frame[frame]
        length = min(item["stop"] - item["start"], m_stop - m_start)
        width = used_fields(truth.frame_mod[frame])
        a = llrs[item["start"]:item["start"] + length, :width]
        b = m_llr[m_start:m_start + length, :width]
        agree += int(np.sum((a < 0) == (b < 0)))
        total += a.size
        if frame in parted:
            e, n = frames.symbol_errors(truth, frame, llrs[item["start"]:item["stop"]], mods[item["start"]])
            order = MOD_ORDER[int(truth.frame_mod[frame])]
            stretch["agree"] += int(np.sum((a < 0) == (b < 0)))
            stretch["total"] += a.size
            stretch["errors"] += e
            stretch["symbols"] += n
            stretch["lambda"] += n * theory.ser(order, frame_esn0(truth, frame) - THEORY_MARGIN_DB)
            stretch["low_esn0"] |= frame_esn0(truth, frame) < AGREEMENT_ESN0
            low_esn0 |= frame_esn0(truth, frame) < AGREEMENT_ESN0
            continue
        diff_sum += float(np.sum(np.abs(a - b)))
        diff_count += a.size
        if frame_llr and a.size and float(np.mean(np.abs(a - b))) > FRAME_LLR_DIFF_MAX:
            reasons.append(f"frame {frame}: mean LLR difference {float(np.mean(np.abs(a - b))):.2f} "
                           f"steps above {FRAME_LLR_DIFF_MAX}")
        low_esn0 |= frame_esn0(truth, frame) < AGREEMENT_ESN0
    agreement = agree / total if total else None
    mean_diff = diff_sum / diff_count if diff_count else None
    info.update(agreement=agreement, llr_diff=mean_diff)
    if model_by_frame and rframes and total == 0:
        reasons.append("no frame released by both RTL and model")
    if agreement is not None and not low_esn0 and agreement < AGREEMENT_MIN:
        reasons.append(f"bit agreement {agreement:.4f} below {AGREEMENT_MIN}")
    if mean_diff is not None and mean_diff > LLR_DIFF_MAX:
        reasons.append(f"mean LLR difference {mean_diff:.2f} steps above {LLR_DIFF_MAX}")
    if stretch["total"]:
        stretch_agreement = stretch["agree"] / stretch["total"]
        stretch_bound = stretch["lambda"] + 3 * math.sqrt(stretch["lambda"]) + 3
        info["parted_stretch"] = (stretch_agreement, stretch["errors"], stretch["symbols"], stretch_bound)
        if not stretch["low_esn0"] and stretch_agreement < AGREEMENT_MIN:
            reasons.append(f"bit agreement {stretch_agreement:.4f} below {AGREEMENT_MIN} over the frames "
                           f"where the timing loops parted")
        if stretch["errors"] > stretch_bound:
            reasons.append(f"{stretch['errors']} symbol errors in {stretch['symbols']} symbols where the "
                           f"timing loops parted, bound {stretch_bound:.1f}")

    sessions = meta["sessions"]
    info["lock"] = sessions[0]["lock_symbol"] if sessions else None
    info["slips"] = int(np.sum(slips))
    return info, reasons


def read_drop_counts(directory, channels):
    """Last DROP_FRAMES and DROP_SYMBOLS read of each channel from apb_reads.txt."""
    values = {}
    for _, _, addr, data, error in read_apb_reads(directory):
        if addr < CHANNEL_BASE or error:
            continue
        number, offset = divmod(addr - CHANNEL_BASE, CHANNEL_STRIDE)
        if offset in (DROP_FRAMES, DROP_SYMBOLS):
            values[(number, offset)] = data
    counts = {}
    for number in channels:
        if (number, DROP_FRAMES) in values and (number, DROP_SYMBOLS) in values:
            counts[number] = (values[(number, DROP_FRAMES)], values[(number, DROP_SYMBOLS)])
        else:
            counts[number] = "missing"
    return counts






def session_settings(scen, number, access):
    """Scenario line and settings in force at the start of a session of a channel."""
    ch = scen.channel_at(number, access)
    lines = [event.line for event in scen.events
             if event.channel == number and event.fields and event.cycle <= access]
    line = lines[-1] if lines else scen.channels[number].line
    return (f"scenario line {line}: sps={ch.sps:.2f} rolloff={ch.rolloff:.2f} cfo={ch.cfo:+.4f} "
            f"sto={ch.sto:g}ppm esn0={ch.esn0:g}")


def lock_read(number, placed, reads, sessions, scen=None, every_session=False):
    """STATUS and FREQ reads where gen --lock-read placed them, as (lines, reasons).
    A channel must read LOCK at each, and one that does not is named with both values
    and, given the scenario, with the settings of its session."""
    if not placed:
        return [], ["no STATUS read placed, run gen with --lock-read"]
    if every_session and len(placed) != len(sessions):
        return [], [f"STATUS reads placed in {len(placed)} of {len(sessions)} sessions, run gen with "
                    f"--every-session"]
    lines, reasons = [], []
    for read in placed:
        index = read["session"]
        prefix = f"session {index}: " if every_session else ""
        where = f"at symbol {read['symbol']}"
        values = {}
        for offset in (STATUS, FREQ):
            addr = CHANNEL_BASE + CHANNEL_STRIDE * number + offset
            values[offset] = next(((data, error) for _, cycle, address, data, error in reads
                                   if address == addr and cycle >= read["cycle"]), None)
        if None in values.values():
            reasons.append(f"{prefix}STATUS or FREQ not read {where}")
            continue
        (status, status_error), (freq, freq_error) = values[STATUS], values[FREQ]
        if status_error or freq_error:
            reasons.append(f"{prefix}STATUS or FREQ read {where} refused")
            continue
        state = status & 3
        freq = (freq - (1 << 32) if freq & (1 << 31) else freq) * FREQ_UNIT
        text = (f"STATUS {status:08x} ({STATE_NAMES[state]}, carrier {CARRIER_MODES[(status >> 8) & 3]}), "
                f"FREQ {freq:+.4f} cycles per symbol (model {read['model_freq']:+.4f})")
        lines.append(f"ch {number} " + (f"session {index} " if every_session else "") + f"{where}: {text}")
        if state == 2:
            continue
        model_lock = sessions[index]["lock_symbol"] if index < len(sessions) else None
        reason = f"{prefix}not in LOCK {where}: {text}, model lock at symbol {model_lock}"
        if scen is not None:
            reason += f" ({session_settings(scen, number, sessions[index]['access'])})"
        reasons.append(reason)
    return lines, reasons


def range_text(pair):
    return f"{pair[0]}" if pair[0] == pair[1] else f"{pair[0]} to {pair[1]}"


def channel_set(text):
    channels = set()
    for part in filter(None, text.split(",")):
        low, _, high = part.partition("-")
        channels.update(range(int(low), int(high or low) + 1))
    return channels


def main(argv=None):
    parser = argparse.ArgumentParser(description="Check RTL output against the model")
    parser.add_argument("--dir", required=True)
    parser.add_argument("--allow-drops", action="store_true",
                        help="accept whole frames missing, for runs that overflow an output FIFO")
    parser.add_argument("--delivery", action="store_true",
                        help="require every symbol the model released from the RTL's first frame on")
    parser.add_argument("--stall", default="",
                        help="cycles FIRST-END[,FIRST-END...] of stalled outputs: frames near them may "
                             "be cut short on overflowing channels, every other frame must arrive in full")
    parser.add_argument("--drop-counts", action="store_true",
                        help="compare DROP_FRAMES and DROP_SYMBOLS read at the end with the frames "
                             "and symbols that the output lacks against the model")
    parser.add_argument("--frame-llr", action="store_true",
                        help="hold the mean LLR difference of every frame, not only of the run, "
                             "to the bound, so that one frame demapped with other fields fails")
    parser.add_argument("--self-test", action="store_true",
                        help="after a pass, require the check to reject faulty copies of the output "
                             "of every overflowing channel")
    parser.add_argument("--overflow", default="",
                        help="channels (such as 0-5) whose output FIFO must overflow at the stall")
    parser.add_argument("--lock-by", type=int,
                        help="symbols from the session start within which the unique word that "
                             "moves each channel into LOCK must end, in the model and in the RTL")
    parser.add_argument("--lock-read", action="store_true",
                        help="require LOCK in the STATUS read that gen --lock-read placed for every "
                             "channel, and name STATUS and FREQ of a channel that is not locked")
    parser.add_argument("--ser-skip", default="",
                        help="cycle windows FIRST-END[,FIRST-END] whose frames are left out of "
                             "the symbol error bound and of the frame bound")
    parser.add_argument("--allow-silent", default="",
                        help="channels (such as 1-63) that may release no frame in this run")
    parser.add_argument("--tready-cuts", action="store_true",
                        help="predict the frames that the output FIFOs cut under the random TREADY "
                             "pattern of the run's seed, and require exactly those cuts")
    parser.add_argument("--parted-timing", action="store_true",
                        help="judge the frames where the tracking probe shows the on-time instants of "
                             "the RTL and the model apart by more than the bound by bit agreement and "
                             "the error bound, not by the LLR distance")
    parser.add_argument("--every-session", action="store_true",
                        help="hold --lock-by and --lock-read to every session of a channel, not "
                             "only the first, and name the scenario settings of a session that is "
                             "not locked")
    parser.add_argument("--parted-acquisition", action="store_true",
                        help="judge frames that only one of the RTL and the model released before "
                             "their first common frame of a session against the transmitted frames, "
                             "with both locks held to --lock-by")
    parser.add_argument("--slips", action="store_true",
                        help="require slip flags, in the RTL and the model, exactly on the first frame "
                             "after each carrier jump's next unique word and nowhere else")
    parser.add_argument("--frame-bound", action="store_true",
                        help="hold every released frame to the error bound of the specification")
    parser.add_argument("--first-frame", action="store_true",
                        help="hold the first released frame to the error bound of the specification")
    args = parser.parse_args(argv)
    directory = args.dir
    silent = channel_set(args.allow_silent)
    overflow = channel_set(args.overflow)
    ser_skip = []
    for part in filter(None, args.ser_skip.split(",")):
        first, _, end = part.partition("-")
        ser_skip.append((int(first), int(end)))
    stall = None
    if args.stall:
        stall = []
        for window in args.stall.split(","):
            first, _, end = window.partition("-")
            stall.append((int(first), int(end)))

    try:
        with open(os.path.join(directory, "meta.json")) as handle:
            meta = json.load(handle)
        model = load_model(directory)
        rtl, problems = read_rtl(os.path.join(directory, "out.txt"))
    except (OSError, KeyError, ValueError) as error:
        print(f"FAIL: cannot read the run in {directory}: {error}")
        return 1

    print(f"check {directory}: {len(rtl)} output beats, scenario {meta['scenario']}, seed {meta['seed']}",
          flush=True)
    failures = list(problems)
    known = {int(k) for k in meta["channels"]}
    strangers = sorted(set(int(c) for c in rtl[:, 1]) - known)
    if strangers:
        failures.append(f"output for channels not in the scenario: {strangers}")

    drop_counts = {}
    if args.drop_counts:
        try:
            drop_counts = read_drop_counts(directory, known)
        except (OSError, ValueError) as error:
            failures.append(f"drop counts could not be read: {error}")
            drop_counts = {number: "missing" for number in known}

    reads = None
    scen = None
    if args.lock_read:
        try:
            reads = read_apb_reads(directory)
        except (OSError, ValueError) as error:
            failures.append(f"STATUS and FREQ reads could not be read: {error}")
        if args.every_session:
            try:
                scen = scenario.load(meta["scenario"])
            except (OSError, scenario.ScenarioError) as error:
                failures.append(f"scenario {meta['scenario']} could not be read: {error}")

    prediction = None
    if args.tready_cuts:
        try:
            prediction = predict_cuts(rtl, model, meta, directory)
        except (OSError, KeyError, ValueError) as error:
            failures.append(f"cut prediction could not run: {error}")

    header = (f"{'ch':>3} {'mod':>4} {'EsN0':>5} {'frames':>7} {'symbols':>8} {'SER':>9} "
              f"{'theory':>9} {'lock':>6} {'agree':>7} {'dLLR':>5}  result")
    print(header)
    delivered = {}
    for number in sorted(known):
        info_meta = meta["channels"][str(number)]
        try:
            truth, beats = load_truth(directory, number)
            options = dict(allow_drops=args.allow_drops or stall is not None or args.tready_cuts,
                           delivery=args.delivery, cut_prediction=prediction,
                           stall=stall, overflow=number in overflow, drops=drop_counts.get(number),
                           frame_llr=args.frame_llr, lock_by=args.lock_by, ser_skip=ser_skip,
                           parted_acquisition=args.parted_acquisition, every_session=args.every_session)
            if args.parted_timing:
                options["parted_gaps"] = instant_gaps(directory, meta, number)
            info, reasons = check_channel(number, truth, beats, rtl, model, info_meta, **options)
        except (KeyError, ValueError, IndexError, OSError) as error:
            info, reasons = {}, [f"check could not run: {error}"]

        # frame bounds and slip flags
        if info and (args.slips or args.frame_bound or args.first_frame):
            try:
                more_info, more_reasons = check_frames(number, truth, beats, rtl, model, args.slips,
                                                       args.frame_bound, args.first_frame, ser_skip)
            except (KeyError, ValueError, IndexError) as error:
                more_info, more_reasons = {}, [f"frame and slip check could not run: {error}"]
            info.update(more_info)
            reasons += more_reasons

        # state and frequency read at the lock bound
        status_lines = []
        if args.lock_read and reads is not None:
            status_lines, more_reasons = lock_read(number, info_meta.get("lock_read"), reads,
                                                   info_meta["sessions"], scen, args.every_session)
            reasons += more_reasons
        order = MOD_ORDER[info_meta["mod"]]
        ser = info.get("errors", 0) / info["symbols"] if info.get("symbols") else float("nan")
        expected = theory.ser(order, info_meta["esn0"])
        agreement = info.get("agreement")
        diff = info.get("llr_diff")
        print(f"{number:>3} {['bpsk', 'qpsk', '8psk', 'qpsk'][info_meta['mod']]:>4} "
              f"{info_meta['esn0']:>5.1f} {info.get('frames', 0):>3}/{info.get('model_frames', 0):<3} "
              f"{info.get('symbols', 0):>8} {ser:>9.2e} {expected:>9.2e} "
              f"{str(info.get('lock')):>6} "
              f"{'-' if agreement is None else f'{agreement:.4f}':>7} "
              f"{'-' if diff is None else f'{diff:.2f}':>5}  {'FAIL' if reasons else 'pass'}", flush=True)
        if not info.get("frames") and not info.get("model_frames") and number not in silent:
            reasons.append("neither the RTL nor the model released a frame")
        failures += [f"ch {number}: {reason}" for reason in reasons]
        if len(info.get("session_firsts", [])) > 1:
            print(f"    sessions: ch {number} first frames of the model and the RTL "
                  f"{', '.join(f'{m}/{r}' for m, r in info['session_firsts'])}", flush=True)
        if args.slips:
            print(f"    slips: ch {number} flagged frames {info.get('slip_frames', [])}, "
                  f"transmitted jumps at symbols {info.get('jumps', [])}", flush=True)
        if args.first_frame and info.get("first_frame"):
            frame, e, n, limit = info["first_frame"]
            print(f"    frames: ch {number} first frame {frame} with {e} errors in {n}, bound {limit:.1f}",
                  flush=True)
        if args.frame_bound and info.get("worst_frame"):
            frame, e, n, limit = info["worst_frame"]
            print(f"    frames: ch {number} frame {frame} closest to its bound with {e} errors in {n}, "
                  f"bound {limit:.1f}", flush=True)
        if stall is not None:
            print(f"    stall: ch {number} lost {info.get('lost_at_stall', 0)} frames at the stall, "
                  f"overflow {'expected' if number in overflow else 'not allowed'}", flush=True)
        if ser_skip:
            print(f"    ser: ch {number} left {info.get('ser_skipped', 0)} frames in the settling "
                  f"windows out of the bound", flush=True)
        for line in status_lines:
            print(f"    status: {line}", flush=True)
        for index, delay, model_lock in info.get("rtl_locks", []):
            where = f" session {index}" if args.every_session else ""
            print(f"    lock: ch {number}{where} RTL about symbol {delay:.0f}, model symbol "
                  f"{model_lock}, bound {args.lock_by}", flush=True)
        for index, session in enumerate(info_meta["sessions"]):
            for access, symbol, beat in session.get("commits_applied", []):
                print(f"    commit: ch {number} session {index}, written in cycle {access}, "
                      f"new fields from symbol {symbol}", flush=True)
        if info.get("one_sided") and any(info["one_sided"]):
            rtl_side, model_side = info["one_sided"]
            print(f"    one-sided: ch {number} frames {rtl_side} released by the RTL only and "
                  f"{model_side} by the model only, before their first common frame", flush=True)
        if args.parted_timing and "parted" in info:
            largest = max((gap for gaps in options["parted_gaps"] for gap in gaps[1]), default=0.0)
            print(f"    parted: ch {number} instants up to {largest:.3f} symbols apart, frames beyond "
                  f"{PARTED_TIMING} {sorted(info['parted'])}", flush=True)
            if "parted_stretch" in info:
                agreement, errors, symbols, bound = info["parted_stretch"]
                print(f"    parted: ch {number} agreement {agreement:.4f} and {errors} symbol errors in "
                      f"{symbols} symbols over those frames, bound {bound:.1f}", flush=True)
        if "cuts" in info:
            cut_info = info["cuts"]
            print(f"    cuts: ch {number} frames {cut_info['cut']} cut as predicted, {cut_info['whole']} whole "
                  f"as predicted, {len(cut_info['open'])} left open by the prediction"
                  + "".join(f", {frame} {'cut' if short else 'whole'}" for frame, short in cut_info["open"]),
                  flush=True)
        if args.drop_counts and "drop_frames" in info:
            read = info.get("drop_read")
            print(f"    drops: ch {number} read {'-' if read is None else read[0]} frames and "
                  f"{'-' if read is None else read[1]} symbols, output lacks {range_text(info['drop_frames'])} "
                  f"frames and {range_text(info['drop_symbols'])} symbols "
                  f"(output latency {info['latency']} cycles)", flush=True)
        if args.delivery:
            delivered[number] = (info.get("expected", 0), info.get("delivered", 0), info.get("flushed", 0))

        # the check must reject faulty copies of an overflowing channel's output
        if args.self_test and (number in overflow or prediction is not None) and not reasons:
            cases = corruptions(rtl, number, options["drops"])
            if not cases:
                failures.append(f"ch {number}: self-test found too few frames to corrupt")
            for name, table, drops in cases:
                _, caught = check_channel(number, truth, beats, table, model, info_meta,
                                          **dict(options, drops=drops))
                print(f"    self-test: ch {number}, {name}: "
                      f"{'rejected, ' + caught[0] if caught else 'NOT rejected'}", flush=True)
                if not caught:
                    failures.append(f"ch {number}: self-test case '{name}' passes the check")

        # a frame predicted whole and cut short, with counters that agree with the cut
        if args.self_test and prediction is not None and not reasons:
            table, drops = cut_tail(rtl, number, truth, beats, prediction, options["drops"])
            if table is None:
                failures.append(f"ch {number}: self-test found no delivered frame predicted whole")
            else:
                _, caught = check_channel(number, truth, beats, table, model, info_meta,
                                          **dict(options, drops=drops))
                caught = [reason for reason in caught if "predicted whole" in reason]
                print(f"    self-test: ch {number}, last {TAIL_CUT} symbols of a frame predicted whole "
                      f"removed: {'rejected, ' + caught[0] if caught else 'NOT rejected by the cut rule'}",
                      flush=True)
                if not caught:
                    failures.append(f"ch {number}: self-test with a frame predicted whole cut short "
                                    f"passes the cut rule")

        # the one-sided frames must fail their rule with signs flipped on either side
        if args.self_test and info.get("one_sided") and any(info["one_sided"]) and not reasons:
            rtl_side, model_side = info["one_sided"]
            table, changed = rtl, model
            if rtl_side:
                table = flip_signs(rtl, number, truth, beats, set(rtl_side))
            if model_side:
                changed = flip_model_signs(model, number, set(model_side))
            _, caught = check_channel(number, truth, beats, table, changed, info_meta, **options)
            caught = [reason for reason in caught if "only" in reason]
            print(f"    self-test: ch {number}, one LLR sign in {FLIP_EVERY} flipped in the one-sided frames: "
                  f"{'rejected, ' + '; '.join(caught) if caught else 'NOT rejected by the one-sided rule'}",
                  flush=True)
            if not caught:
                failures.append(f"ch {number}: self-test with flipped signs in the one-sided frames passes")

        # the parted-loop rule must reject the frames it exempts with their signs flipped
        if args.self_test and info.get("parted") and not reasons:
            table = flip_signs(rtl, number, truth, beats, set(info["parted"]))
            _, caught = check_channel(number, truth, beats, table, model, info_meta, **options)
            caught = [reason for reason in caught if "timing loops parted" in reason]
            print(f"    self-test: ch {number}, one LLR sign in {FLIP_EVERY} flipped in the parted frames: "
                  f"{'rejected, ' + '; '.join(caught) if caught else 'NOT rejected by the parted-loop rule'}",
                  flush=True)
            if not caught:
                failures.append(f"ch {number}: self-test with flipped signs in the parted frames passes "
                                f"the parted-loop rule")

    # Judge the NOISE reads that the testbench only logged
    try:
        failures += noise_reads.judge(directory, meta)
    except (OSError, KeyError, ValueError) as error:
        failures.append(f"NOISE reads could not be judged: {error}")

    if args.delivery:
        expected = sum(totals[0] for totals in delivered.values())
        got = sum(totals[1] for totals in delivered.values())
        flushed = sum(totals[2] for totals in delivered.values())
        print(f"delivery: {got} of {expected} expected symbols over {len(delivered)} channels, "
              f"{flushed} flushed by restarts", flush=True)
        if expected == 0:
            failures.append("delivery: the model released no symbol to check")

    if failures:
        print("FAIL")
        for reason in failures[:50]:
            print(f"  {reason}")
        if len(failures) > 50:
            print(f"  ... and {len(failures) - 50} more")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
