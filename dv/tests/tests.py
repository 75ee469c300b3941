# Test list
#
# Each top-level test replays one scenario (through the model's generator) or
# one hand-written case directory under dv/tests/cases/. Fields:
#   name         test name, also the TEST= of make sim
#   scen         scenario file, relative to dv/tests/cases/
#   case         hand-written case directory with slots.txt and apb.txt
#   program      Python module that writes slots.txt and apb.txt for a build and seed
#   build        default build
#   seed         default seed
#   tready       output TREADY pattern: always, random, stall or window
#   stall        list of (first, end) cycles of TREADY low for the window pattern
#   reset_at     cycle at which a reset in mid-traffic starts, 16 cycles long, or a list of them
#   keep_going   list every APB mismatch and fail at the end, instead of stopping at the first
#   xcheck       rerun from all-zero and all-one initial state and require the same outputs
#   ci           part of make test
#   known_issue  one-line reason of a listed failure
#   known_failures  every failure of the known issue at the test's own build and seed, named
#                as the runner prints them; the test reports XFAIL only when exactly these occur
#   gen_args     extra options of dv.model.gen (--port-counts)
#   check_args   extra options of dv.model.check (--delivery)
#   alone        scenario with one channel of the test alone or among other
#                channels; its output beats for that channel must equal those of the test
#   alone_gen_args  gen_args of the alone run, when they differ from the test's
#   whole        compare every session of the channel, starting at the same beats
#   channel      the channel compared with the alone run
#   channels     list of channels compared with the alone run, instead of channel
#   alone_channel  channel of the alone run that sends the same samples as the
#                compared ones (scenario key wave), if not the same number
#   session      the channel's session in the test compared with the alone run,
#                from 0; without it the channel must have one session
#   ber_args     run dv.model.ber after the check with these options
#   track        build the testbench with the tracking probe and write track.txt

# Sessions of the acq_8psk_edge runs whose frequency loop settles at its false point near the
# carrier offset minus 1/8 of its sign, by run
EDGE_ISSUES = {
    2: dict(
        known_issue="sessions 7 of ch 0 and 16 of ch 6 stay in SEARCH at the frequency loop's false point "
                    "in the RTL and the model, and session 17 of ch 5 in the RTL alone",
        known_failures=[
            "check: ch 0: session 7: model lock at symbol None, bound 3000",
            "check: ch 0: session 7: RTL lock not seen, bound 3000",
            "check: ch 0: session 7: not in LOCK at symbol 3000: STATUS 00000000 (SEARCH, carrier frequency), "
            "FREQ +0.0749 cycles per symbol (model +0.0760), model lock at symbol None (scenario line 123: "
            "sps=2.93 rolloff=0.20 cfo=-0.0492 sto=-153ppm esn0=25)",
            "check: ch 5: session 17: model released frames from 427, RTL none",
            "check: ch 5: session 17: RTL lock not seen, bound 3000",
            "check: ch 5: session 17: not in LOCK at symbol 3000: STATUS 00000000 (SEARCH, carrier frequency), "
            "FREQ +0.0743 cycles per symbol (model -0.0403), model lock at symbol 1544 (scenario line 259: "
            "sps=2.57 rolloff=0.35 cfo=-0.0483 sto=188ppm esn0=16)",
            "check: ch 6: session 16: model lock at symbol None, bound 3000",
            "check: ch 6: session 16: RTL lock not seen, bound 3000",
            "check: ch 6: session 16: not in LOCK at symbol 3000: STATUS 00000000 (SEARCH, carrier frequency), "
            "FREQ -0.0860 cycles per symbol (model -0.0804), model lock at symbol None (scenario line 237: "
            "sps=2.48 rolloff=0.20 cfo=+0.0458 sto=17ppm esn0=16)",
        ],
    ),
    7: dict(
        known_issue="session 4 of ch 2 stays in SEARCH at the frequency loop's false point in the RTL and "
                    "the model",
        known_failures=[
            "check: ch 2: session 4: model lock at symbol None, bound 3000",
            "check: ch 2: session 4: RTL lock not seen, bound 3000",
            "check: ch 2: session 4: not in LOCK at symbol 3000: STATUS 00000000 (SEARCH, carrier frequency), "
            "FREQ +0.0760 cycles per symbol (model +0.0798), model lock at symbol None (scenario line 79: "
            "sps=3.07 rolloff=0.20 cfo=-0.0488 sto=159ppm esn0=25)",
        ],
    ),
    8: dict(
        known_issue="sessions 1 of ch 1 and 11 of ch 2 stay in SEARCH at the frequency loop's false point "
                    "in the RTL and the model",
        known_failures=[
            "check: ch 1: session 1: model lock at symbol None, bound 3000",
            "check: ch 1: session 1: RTL lock not seen, bound 3000",
            "check: ch 1: session 1: not in LOCK at symbol 3000: STATUS 00000000 (SEARCH, carrier frequency), "
            "FREQ -0.0757 cycles per symbol (model -0.0758), model lock at symbol None (scenario line 17: "
            "sps=2.81 rolloff=0.35 cfo=+0.0498 sto=-32ppm esn0=25)",
            "check: ch 2: session 11: model lock at symbol None, bound 3000",
            "check: ch 2: session 11: RTL lock not seen, bound 3000",
            "check: ch 2: session 11: not in LOCK at symbol 3000: STATUS 00000000 (SEARCH, carrier frequency), "
            "FREQ -0.0769 cycles per symbol (model -0.0758), model lock at symbol None (scenario line 189: "
            "sps=3.31 rolloff=0.20 cfo=+0.0497 sto=-88ppm esn0=25)",
        ],
    ),
}

TESTS = [
    dict(
        name="reset_apb",
        case="reset_apb",
        build="large",
        seed=1,
        tready="random",
        xcheck=True,
        ci=True,
    ),
    dict(
        name="regs_map",
        program="dv.tests.regs_map",
        build="large",
        seed=1,
        tready="always",
        ci=True,
    ),
    dict(
        name="regs_map_small",
        program="dv.tests.regs_map",
        build="small",
        seed=2,
        tready="always",
        ci=True,
    ),
    dict(
        name="irq",
        scen="scen/irq.txt",
        build="small",
        seed=12,
        tready="always",
        # Output stops between the loss and the second lock, and after the channel is switched off
        quiet=40000,
        reset_at=140000,
        gen_args=["--port-counts", "--checks", "dv.tests.irq_checks", "--reset-at", "140000"],
        check_args=["--delivery"],
        ci=True,
    ),
    dict(
        name="commit_pending",
        scen="scen/commit_pending.txt",
        build="small",
        seed=12,
        tready="always",
        gen_args=["--checks", "dv.tests.commit_checks"],
        ci=True,
    ),
    dict(
        name="agc_limit",
        program="dv.tests.agc_limit",
        build="small",
        seed=3,
        tready="always",
        ci=True,
    ),
    dict(
        name="agc_zero_power",
        program="dv.tests.agc_zero_power",
        build="small",
        seed=3,
        tready="always",
        ci=True,
    ),
    dict(
        name="irq_timing",
        program="dv.tests.irq_timing",
        build="small",
        seed=1,
        tready="always",
        ci=True,
    ),
    dict(
        name="read_carry",
        program="dv.tests.read_carry",
        build="small",
        seed=1,
        tready="always",
        ci=True,
    ),
    dict(
        name="status_run",
        scen="scen/status_run.txt",
        build="small",
        seed=6,
        tready="always",
        # The output stops from the restart until the second lock
        quiet=40000,
        track=True,
        gen_args=["--port-counts", "--checks", "dv.tests.status_checks"],
        check_args=["--delivery"],
        ci=True,
    ),
    dict(
        name="status_run_seed5",
        scen="scen/status_run.txt",
        build="small",
        seed=5,
        tready="always",
        quiet=40000,
        track=True,
        gen_args=["--port-counts", "--checks", "dv.tests.status_checks"],
        check_args=["--delivery"],
        ci=True,
    ),
    dict(
        name="status_sps2",
        scen="scen/status_sps2.txt",
        build="small",
        seed=2,
        tready="always",
        # status_run at exactly 2.0 samples per symbol, where the timing NCO crosses its
        # wrap about every 2,500 symbols
        quiet=40000,
        track=True,
        gen_args=["--port-counts", "--checks", "dv.tests.status_checks"],
        check_args=["--delivery"],
        ci=False,
        known_issue="four NOISE reads at the timing NCO wrap are about twice the model's over unique "
                    "words whose instants part by 0.031 to 0.057 of a symbol, below the 0.1 that exempts them",
        known_failures=[
            "check: ch 0 session 0 word ending at symbol 1047: NOISE 12, bound 5 to 9 (model 7.1), "
            "instants up to 0.057 of a symbol apart",
            "check: ch 0 session 0 word ending at symbol 1175: NOISE 13, bound 4 to 7 (model 5.5), "
            "instants up to 0.046 of a symbol apart",
            "check: ch 0 session 1 word ending at symbol 8675: NOISE 16, bound 5 to 9 (model 7.2), "
            "instants up to 0.047 of a symbol apart",
            "check: ch 0 session 1 word ending at symbol 11235: NOISE 14, bound 5 to 9 (model 7.1), "
            "instants up to 0.031 of a symbol apart"],
    ),
    dict(
        name="irq_large",
        scen="scen/irq40.txt",
        build="large",
        seed=12,
        tready="always",
        quiet=40000,
        reset_at=140000,
        gen_args=["--port-counts", "--checks", "dv.tests.irq_checks", "--reset-at", "140000"],
        check_args=["--delivery"],
        ci=True,
    ),
    dict(
        name="drop_irq",
        scen="scen/stall8.txt",
        build="small",
        seed=81,
        tready="window",
        stall=[(240000, 241500)],
        gen_args=["--port-counts", "--out-count", "--checks", "dv.tests.drop_checks"],
        check_args=["--stall", "240000-241500", "--overflow", "0,2,3,5"],
        ci=True,
    ),
    dict(
        name="counters8",
        scen="scen/mix8.txt",
        build="small",
        seed=8,
        tready="always",
        gen_args=["--port-counts", "--checks", "dv.tests.counters"],
        check_args=["--delivery"],
        ci=True,
    ),
    dict(
        name="counters64",
        scen="scen/mix64.txt",
        build="large",
        seed=64,
        tready="always",
        gen_args=["--port-counts", "--checks", "dv.tests.counters"],
        check_args=["--delivery"],
        ci=False,
    ),
    dict(
        name="reset_mid",
        case="reset_mid",
        build="large",
        seed=2,
        tready="always",
        reset_at=400,
        xcheck=True,
        ci=True,
    ),
    dict(
        name="reset_traffic",
        scen="scen/reset_traffic.txt",
        build="small",
        seed=29,
        tready="window",
        # Reset from cycle 36,000 to 36,015 while every channel is locked and its symbols
        # wait behind a stalled output. The APB program reads reset values in cycle 36,016,
        # which carries a beat, then configures and enables every channel again.
        stall=[(35800, 36100)],
        reset_at=36000,
        xcheck=True,
        gen_args=["--port-counts", "--reset-at", "36000"],
        check_args=["--delivery", "--stall", "35800-36100"],
        ci=True,
    ),
    dict(
        name="qpsk_sps4",
        scen="scen/qpsk_sps4.txt",
        build="large",
        seed=4,
        tready="random",
        xcheck=True,
        ci=True,
    ),
    dict(
        name="qpsk_sps37",
        scen="scen/qpsk_sps37.txt",
        build="large",
        seed=37,
        tready="always",
        ci=True,
    ),
    dict(
        name="qpsk_reenable",
        scen="scen/qpsk_reenable.txt",
        build="large",
        seed=21,
        tready="always",
        # The new acquisition after the enable rise is silent for about 6,000 symbols
        quiet=60000,
        ci=True,
    ),
    dict(
        name="commit_lock",
        scen="scen/commit_lock.txt",
        build="large",
        seed=21,
        tready="always",
        ci=True,
    ),
    dict(
        name="qpsk_sps4_small",
        scen="scen/qpsk_sps4.txt",
        build="small",
        seed=5,
        tready="always",
        ci=True,
    ),
    dict(
        name="level_low",
        scen="scen/level_low.txt",
        build="large",
        seed=45,
        tready="always",
        gen_args=["--agc-read"],
        check_args=["--lock-by", "3000"],
        ci=True,
    ),
    dict(
        name="level_high",
        scen="scen/level_high.txt",
        build="large",
        seed=3,
        tready="always",
        gen_args=["--agc-read"],
        check_args=["--lock-by", "3000"],
        ci=True,
    ),
    dict(
        name="input_step_30db",
        scen="scen/input_step_30db.txt",
        build="large",
        seed=30,
        tready="always",
        gen_args=["--agc-read"],
        # The frames within 1,024 symbols of each step are held to the model only
        check_args=["--lock-by", "3000", "--ser-skip", "40000-49000,80000-89000"],
        ci=True,
    ),
    dict(
        name="qpsk_hb1",
        scen="scen/qpsk_hb1.txt",
        build="large",
        seed=61,
        tready="random",
        ci=True,
    ),
    dict(
        name="qpsk_hb2",
        scen="scen/qpsk_hb2.txt",
        build="large",
        seed=62,
        tready="always",
        ci=True,
    ),
    dict(
        name="qpsk_hb3",
        scen="scen/qpsk_hb3.txt",
        build="large",
        seed=63,
        tready="always",
        ci=True,
    ),
    dict(
        name="qpsk_hb1_small",
        scen="scen/qpsk_hb1.txt",
        build="small",
        seed=65,
        tready="always",
        ci=True,
    ),
    dict(
        name="qpsk_hb2_small",
        scen="scen/qpsk_hb2.txt",
        build="small",
        seed=66,
        tready="random",
        ci=True,
    ),
    dict(
        name="mix_ratios",
        scen="scen/mix_ratios.txt",
        build="large",
        seed=70,
        tready="always",
        gen_args=["--port-counts"],
        check_args=["--delivery"],
        ci=True,
    ),
    dict(
        name="stall_restart",
        scen="scen/stall8.txt",
        build="small",
        seed=81,
        tready="window",
        # TREADY low for 1,500 cycles while channels 1 and 4 restart. Their losses
        # fall in the frame that the restart flushes, so only 0, 2, 3 and 5 must show an overflow.
        stall=[(240000, 241500)],
        gen_args=["--port-counts", "--out-count"],
        check_args=["--stall", "240000-241500", "--overflow", "0,2,3,5"],
        ci=True,
    ),
    dict(
        name="stall_restart_drops",
        scen="scen/stall8.txt",
        build="small",
        seed=81,
        tready="window",
        # stall_restart with DROP_FRAMES and DROP_SYMBOLS read at the end. The restarted
        # channels 1 and 4 must show the overflow before their restart in DROP_FRAMES.
        stall=[(240000, 241500)],
        gen_args=["--port-counts", "--out-count", "--drop-counts"],
        check_args=["--stall", "240000-241500", "--overflow", "0,2,3,5", "--drop-counts"],
        ci=True,
    ),
    dict(
        name="fifo_overflow",
        scen="scen/fifo8.txt",
        build="small",
        seed=91,
        tready="window",
        # Channel 0 overflows at each stall: in mid-frame, across a frame start and just
        # after a frame start. The slow channels 1 to 3 hold at most 13 symbols per stall.
        stall=[(158000, 159200), (175900, 177100), (189000, 190200)],
        gen_args=["--port-counts", "--out-count", "--drop-counts"],
        check_args=["--stall", "158000-159200,175900-177100,189000-190200", "--overflow", "0",
                    "--drop-counts", "--self-test"],
        ci=True,
    ),
    dict(
        name="mix8",
        scen="scen/mix8.txt",
        build="small",
        seed=8,
        tready="always",
        gen_args=["--port-counts"],
        check_args=["--delivery"],
        ci=True,
    ),
    dict(
        name="mixmod8",
        scen="scen/mixmod8.txt",
        build="small",
        seed=88,
        tready="always",
        gen_args=["--port-counts"],
        check_args=["--delivery"],
        ci=True,
    ),
    dict(
        name="iso8",
        scen="scen/iso8.txt",
        alone="scen/iso8_alone.txt",
        channel=3,
        build="small",
        seed=31,
        tready="always",
        gen_args=["--port-counts"],
        # The channels around the watched one start and stop, and may not lock
        check_args=["--delivery", "--allow-silent", "0-2,4-7"],
        ci=True,
    ),
    dict(
        name="full8",
        scen="scen/full8.txt",
        build="small",
        seed=2,
        tready="always",
        gen_args=["--port-counts"],
        check_args=["--delivery"],
        ci=True,
    ),
    dict(
        name="mix64",
        scen="scen/mix64.txt",
        build="large",
        seed=64,
        tready="always",
        gen_args=["--port-counts"],
        check_args=["--delivery"],
        ci=False,
    ),
    dict(
        name="mix64_blt",
        scen="scen/mix64_blt.txt",
        build="large",
        seed=64,
        tready="always",
        gen_args=["--port-counts"],
        # The typed BLT of the roll-off 0.05 channels is now their default, so this run equals mix64
        check_args=["--delivery", "--parted-acquisition", "--lock-by", "3000", "--self-test"],
        ci=False,
    ),
    dict(
        name="mixmod64",
        scen="scen/mixmod64.txt",
        build="large",
        seed=65,
        tready="always",
        gen_args=["--port-counts"],
        check_args=["--delivery"],
        ci=False,
        known_issue="the roll-off 0.05 8PSK channels 14, 26, 38 and 50 at 18 dB exceed the SER bound, "
                    "and the model exceeds it on three of them",
        known_failures=["check: ch 14: 5 symbol errors in 3035 symbols, bound 4.3",
                        "check: ch 26: 11 symbol errors in 5693 symbols, bound 4.9",
                        "check: ch 38: 5 symbol errors in 3297 symbols, bound 4.4",
                        "check: ch 50: 9 symbol errors in 4634 symbols, bound 4.7"],
    ),
    dict(
        name="full64",
        scen="scen/full64.txt",
        build="large",
        seed=3,
        tready="always",
        gen_args=["--port-counts"],
        check_args=["--delivery"],
        ci=False,
    ),
    dict(
        name="iso64",
        scen="scen/iso64.txt",
        alone="scen/iso64_alone.txt",
        channel=0,
        build="large",
        seed=5,
        tready="always",
        gen_args=["--port-counts"],
        # The channels around the watched one start and stop, and may not lock
        check_args=["--delivery", "--allow-silent", "1-63"],
        ci=False,
    ),
    dict(
        name="restart_beat",
        scen="scen/restart_beat.txt",
        build="small",
        seed=7,
        tready="always",
        gen_args=["--port-counts"],
        check_args=["--delivery"],
        ci=True,
    ),
    dict(
        name="restart_first",
        scen="scen/restart_first.txt",
        build="small",
        seed=17,
        tready="always",
        # The channel's first beat after the hold-off and a refused second restart share
        # the first cycle after the hold-off
        gen_args=["--port-counts", "--restart-probe"],
        check_args=["--delivery"],
        ci=True,
    ),
    dict(
        name="restart_post",
        scen="scen/restart_post.txt",
        alone="scen/restart_post_alone.txt",
        channel=0,
        session=2,
        build="small",
        seed=19,
        tready="always",
        gen_args=["--port-counts"],
        check_args=["--delivery"],
        ci=True,
    ),
    dict(
        name="commit_uw",
        scen="scen/commit_uw.txt",
        build="small",
        seed=23,
        tready="always",
        # Each commit is followed by a shadow write and a second commit, both refused
        gen_args=["--port-counts", "--commit-probe"],
        check_args=["--delivery", "--frame-llr"],
        ci=True,
    ),
    dict(
        name="commit_sps",
        scen="scen/commit_sps.txt",
        alone="scen/commit_sps_alone.txt",
        channel=0,
        session=1,
        build="small",
        seed=33,
        tready="always",
        # The committed SPS starts a new session at switch beat 5,331 (cycle 21,327), where
        # the alone run enables the channel
        gen_args=["--port-counts"],
        check_args=["--delivery"],
        ci=True,
    ),
    dict(
        name="nco_wrap",
        scen="scen/nco_wrap.txt",
        build="large",
        seed=41,
        tready="always",
        gen_args=["--port-counts"],
        check_args=["--delivery"],
        ci=True,
    ),
    dict(
        name="restart_bp",
        scen="scen/restart_bp.txt",
        alone="scen/restart_bp_alone.txt",
        channel=0,
        session=1,
        build="large",
        seed=43,
        tready="random",
        gen_args=["--port-counts"],
        check_args=["--delivery"],
        ci=True,
    ),
    dict(
        name="bpsk_sps4",
        scen="scen/bpsk_sps4.txt",
        build="large",
        seed=13,
        tready="always",
        ci=True,
    ),
    dict(
        name="8psk_sps4",
        scen="scen/8psk_sps4.txt",
        build="large",
        seed=14,
        tready="always",
        ci=True,
    ),
    dict(
        name="8psk_sps4_seed2",
        scen="scen/8psk_sps4.txt",
        build="large",
        seed=2,
        tready="always",
        ci=True,
    ),
    dict(
        name="acq_8psk_reset",
        scen="scen/acq_8psk_reset.txt",
        build="large",
        seed=8,
        tready="always",
        # ACQ keeps its reset value, whose FLL gain is twice the 8PSK design. Every channel
        # must read LOCK in STATUS at symbol 2,000 and lock by then in the model. The
        # frequency loops of the RTL and the model often part at this gain, so the two
        # may lock a few frames apart.
        gen_args=["--lock-read", "2000"],
        check_args=["--lock-by", "2000", "--lock-read", "--parted-acquisition"],
        ci=True,
    ),
    dict(
        name="acq_8psk_reset_seed9",
        scen="scen/acq_8psk_reset.txt",
        build="large",
        seed=9,
        tready="always",
        gen_args=["--lock-read", "2000"],
        check_args=["--lock-by", "2000", "--lock-read", "--parted-acquisition"],
        ci=False,
        known_issue="a noise jump found in the last quarter of a unique word inflates sigma2 of channel 15 "
                    "about fivefold, and the frame after it, also in the model, matches no transmitted frame",
        known_failures=["check: ch 15: frame at output symbol 1536 matches no transmitted frame (best 0.65)",
                        "check: ch 15: 132 symbol errors in 2234 symbols, bound 71.9"],
    ),
    # 1,040 8PSK acquisitions at ACQ's reset value and carrier offsets of 0.04 to 0.05 either way,
    # a restart every 3,100 symbols, each locked by symbol 3,000 in STATUS and in the model
    *[dict(
        name=f"acq_8psk_edge{run}",
        scen=f"scen/acq_8psk_edge{run}.txt",
        build="small",
        seed=run,
        tready="always",
        gen_args=["--lock-read", "3000", "--every-session"],
        check_args=["--lock-by", "3000", "--lock-read", "--every-session", "--parted-acquisition"],
        ci=True,
        **EDGE_ISSUES.get(run, {}),
    ) for run in range(1, 9)],
    dict(
        name="8psk_phases",
        scen="scen/8psk_phases.txt",
        build="large",
        seed=9,
        tready="always",
        check_args=["--slips", "--first-frame"],
        ci=True,
    ),
    dict(
        name="ser_short",
        scen="scen/ser_short.txt",
        build="large",
        seed=1,
        tready="always",
        # Target 2 on 20,000 symbols per point, failing only where the errors rule
        # out a loss of 0.5 dB at 99.9% confidence
        ber_args=["--short", "--symbols", "20000"],
        ci=True,
    ),
    dict(
        name="qpsk_sps2_blt10",
        scen="scen/qpsk_sps2_blt10.txt",
        build="large",
        seed=10,
        tready="always",
        ci=True,
    ),
    dict(
        name="8psk_phases_small",
        scen="scen/8psk_phases.txt",
        build="small",
        seed=19,
        tready="always",
        gen_args=["--slip-count"],
        check_args=["--slips", "--first-frame"],
        ci=True,
    ),
    dict(
        name="uw_slip",
        scen="scen/uw_slip.txt",
        build="small",
        seed=11,
        tready="always",
        gen_args=["--slip-count"],
        check_args=["--delivery", "--slips", "--frame-bound"],
        ci=True,
    ),
    dict(
        name="timing_slip",
        scen="scen/timing_slip.txt",
        build="small",
        seed=3,
        tready="always",
        # Frame starts move by one symbol in LOCK on every channel. After a loss of
        # lock the output stops until the next lock.
        quiet=60000,
        gen_args=["--port-counts", "--checks", "dv.tests.counters", "--checks", "dv.tests.shift_checks"],
        check_args=["--delivery", "--frame-bound"],
        ci=True,
    ),
    dict(
        name="timing_slip_commit",
        scen="scen/timing_slip_commit.txt",
        build="small",
        seed=3,
        tready="always",
        # The frame shifts of timing_slip channels 0 and 1 meet a held commit of
        # LLR_SHIFT that applies right after the first missed word
        quiet=60000,
        gen_args=["--port-counts", "--checks", "dv.tests.counters", "--checks", "dv.tests.shift_checks"],
        check_args=["--delivery", "--frame-bound"],
        ci=True,
    ),
    dict(
        name="handover_step_frame",
        scen="scen/handover_step_frame.txt",
        build="small",
        seed=30,
        tready="always",
        # A 30 dB step in the payload after the unique word that moves each channel into
        # LOCK or after the next word. A loss of lock stops the output for several frames.
        quiet=40000,
        gen_args=["--port-counts", "--agc-read", "--checks", "dv.tests.counters",
                  "--checks", "dv.tests.handover_checks"],
        check_args=["--delivery", "--slips", "--frame-bound", "--lock-by", "3000",
                    "--ser-skip", "13700-35500"],
        ci=True,
        known_issue="after the step the RTL finds the unique word of channel 2 ending at symbol 1545, "
                    "which the model misses, so UW_MISSES reads 1 where the model counts 2",
        known_failures=["tb: read ch 2 UW_MISSES: got 00000001, expected 00000002 under mask ffffffff"],
    ),
    dict(
        name="handover_step_word",
        scen="scen/handover_step_word.txt",
        build="small",
        seed=30,
        tready="always",
        # A 30 dB step inside one of the two unique words after the one that moves each
        # channel into LOCK
        quiet=40000,
        gen_args=["--port-counts", "--agc-read", "--checks", "dv.tests.counters",
                  "--checks", "dv.tests.handover_checks"],
        check_args=["--delivery", "--slips", "--frame-bound", "--lock-by", "3000",
                    "--ser-skip", "16600-38000"],
        ci=True,
        known_issue="after the step the model's timing loop of channel 1 slips by three symbols and "
                    "misses three unique words, where the RTL misses none and releases frames 9 to 12, "
                    "which the model withholds",
        known_failures=["tb: read ch 1 UW_MISSES: got 00000000, expected 00000003 under mask ffffffff",
                        "check: ch 1: 2 frames released by the RTL and not by the model, first 9",
                        "check: ch 1: session 0: first frame 9, model 13"],
    ),
    dict(
        name="handover_dip",
        scen="scen/handover_dip.txt",
        build="small",
        seed=30,
        tready="always",
        # One of the two unique words after the one that moves each channel into LOCK is
        # wiped by an Es/N0 dip, and no settling window is allowed
        quiet=40000,
        gen_args=["--port-counts", "--checks", "dv.tests.counters", "--checks", "dv.tests.handover_checks"],
        check_args=["--delivery", "--slips", "--frame-bound", "--lock-by", "3000"],
        ci=True,
    ),
    dict(
        name="uw_slip_bp",
        scen="scen/uw_slip.txt",
        build="small",
        seed=11,
        tready="random",
        # The random TREADY pattern overflows the output FIFOs, so the check predicts the
        # frames cut from the pattern and holds the cuts and the drop counters to it
        gen_args=["--slip-count", "--drop-counts"],
        check_args=["--slips", "--frame-bound", "--tready-cuts", "--drop-counts", "--self-test"],
        ci=True,
    ),
    dict(
        name="mod_change",
        scen="scen/mod_change.txt",
        build="large",
        seed=51,
        tready="always",
        check_args=["--delivery", "--frame-bound", "--slips"],
        ci=True,
    ),
    dict(
        name="sps_change",
        scen="scen/sps_change.txt",
        alone="scen/sps_change_other.txt",
        channel=0,
        whole=True,
        build="small",
        seed=52,
        tready="always",
        # The channels around the watched one start and stop, and may not lock. Channel 2's
        # timing loop parts from the model's at the NCO wrap, so its frames there are judged
        # by the parted-loop rule, which the self-test shows can fail.
        track=True,
        check_args=["--delivery", "--allow-silent", "1-7", "--parted-timing", "--self-test"],
        ci=True,
    ),
    dict(
        name="input_spacing",
        scen="scen/input_spacing.txt",
        alone="scen/input_spacing_alone.txt",
        channels=list(range(24)) + [40],
        build="large",
        seed=91,
        tready="always",
        # Bursts of channels 0, 5, 12, 23 and 40 break the input rule. Every channel's
        # output must equal the run without the bursts.
        gen_args=["--port-counts", "--checks", "dv.tests.spacing_checks"],
        alone_gen_args=["--port-counts"],
        check_args=["--delivery"],
        ci=True,
    ),
    dict(
        name="restart_bus",
        scen="scen/restart_bus.txt",
        alone="scen/restart_bus_alone.txt",
        channel=7,
        session=1,
        build="small",
        seed=71,
        tready="always",
        # Sessions of channels 0 to 6 at switch beats in seven consecutive cycles meet
        # the restart of channel 7 in the middle. Every channel then acquires again,
        # so the output stops for about 10,000 cycles.
        quiet=20000,
        gen_args=["--port-counts", "--checks", "dv.tests.crowd_checks"],
        alone_gen_args=["--port-counts"],
        check_args=["--delivery"],
        ci=True,
    ),
    dict(
        name="restart_table",
        scen="scen/restart_table.txt",
        alone="scen/restart_table_alone.txt",
        channels=list(range(20)),
        alone_channel=0,
        session=1,
        build="large",
        seed=73,
        tready="always",
        # Restarts of channels 13 to 19 within 256 cycles of their sessions, each after
        # 16 restarts or sessions, must be refused. Every session at a switch beat must
        # equal a clean start of the same samples.
        gen_args=["--port-counts", "--checks", "dv.tests.restart_table_checks",
                  "--checks", "dv.tests.crowd_checks"],
        alone_gen_args=["--port-counts"],
        check_args=["--delivery"],
        ci=True,
    ),
    dict(
        name="switch_posts",
        scen="scen/switch_posts.txt",
        alone="scen/switch_posts_alone.txt",
        channels=list(range(8)),
        alone_channel=0,
        session=1,
        build="large",
        seed=75,
        tready="always",
        # Switch posts of channels 0 to 7 in eight consecutive cycles, each with a beat
        # of its channel, meet the configuration words of a commit of channel 8
        gen_args=["--port-counts", "--checks", "dv.tests.crowd_checks"],
        alone_gen_args=["--port-counts"],
        check_args=["--delivery"],
        ci=True,
    ),
    dict(
        name="apply_rows",
        scen="scen/apply_rows.txt",
        alone="scen/apply_rows_alone.txt",
        channel=0,
        session=1,
        build="small",
        seed=79,
        tready="always",
        # A commit in SEARCH applies new fields by a restart while the channel's beats
        # arrive every second cycle, the first of the new session in cycle t + 17
        gen_args=["--port-counts"],
        check_args=["--delivery"],
        ci=True,
    ),
    dict(
        name="commit_rows",
        scen="scen/commit_rows.txt",
        alone="scen/commit_rows_alone.txt",
        channel=0,
        session=1,
        build="small",
        seed=77,
        tready="always",
        # The commit write of channel 0 copies its configuration words while the
        # channel's beats read them, every second cycle
        gen_args=["--port-counts"],
        check_args=["--delivery"],
        ci=True,
    ),
    dict(
        name="reset_held",
        scen="scen/reset_held.txt",
        build="small",
        seed=3,
        tready="always",
        # A held commit in LOCK, another in phase tracking and an enable rise wait in their
        # access phase through the first three resets. A read sets up in the last cycle of the
        # fourth reset, and the program's first read in the first cycle after the fifth.
        reset_at=[3160, 9400, 12000, 15000, 18000],
        xcheck=True,
        keep_going=True,
        gen_args=["--port-counts", "--checks", "dv.tests.reset_hold_checks", "--reset-at", "3160",
                  "--reset-at", "9400", "--reset-at", "12000", "--reset-at", "15000",
                  "--reset-at", "18000"],
        check_args=["--delivery"],
        ci=True,
    ),
    dict(
        name="reset_held_large",
        scen="scen/reset_held.txt",
        build="large",
        seed=3,
        tready="always",
        reset_at=[3160, 9400, 12000, 15000, 18000],
        xcheck=True,
        keep_going=True,
        gen_args=["--port-counts", "--checks", "dv.tests.reset_hold_checks", "--reset-at", "3160",
                  "--reset-at", "9400", "--reset-at", "12000", "--reset-at", "15000",
                  "--reset-at", "18000"],
        check_args=["--delivery"],
        ci=True,
    ),
    dict(
        name="noise_high",
        scen="scen/noise_high.txt",
        build="small",
        seed=1,
        tready="always",
        # Every NOISE read out of bound is printed before the run fails
        keep_going=True,
        track=True,
        gen_args=["--checks", "dv.tests.noise_checks"],
        ci=True,
    ),
    dict(
        name="noise_high_large",
        scen="scen/noise_high.txt",
        build="large",
        seed=2,
        tready="always",
        keep_going=True,
        track=True,
        gen_args=["--checks", "dv.tests.noise_checks"],
        ci=True,
    ),
]

# Unit tests that fail only from random initial state, with a one-line reason.
# The run from all-zero state must still pass, and the unit then reports XFAIL.
UNIT_KNOWN_ISSUES = {}

