# Test list
#
# Each top-level test replays one scenario (through the model's generator) or
# one hand-written case directory under dv/tests/cases/. Fields:
#   name         test name, also the TEST= of make sim
#   scen         scenario file, relative to dv/tests/cases/
#   case         hand-written case directory with slots.txt and apb.txt
#   build        default build
#   seed         default seed
#   tready       output TREADY pattern: always, random, stall or window
#   stall        (first, end) cycles of TREADY low for the window pattern
#   reset_at     cycle at which a reset in mid-traffic starts, 16 cycles long
#   xcheck       rerun from all-zero and all-one initial state and require the same outputs
#   ci           part of make test
#   known_issue  one-line reason; the test still runs and reports XFAIL
#   gen_args     extra options of dv.model.gen (--port-counts)
#   check_args   extra options of dv.model.check (--delivery)
#   alone        scenario with one channel of the test alone; its output beats
#                for that channel must equal those of the test
#   channel      the channel compared with the alone run
#   session      the channel's session in the test compared with the alone run,
#                from 0; without it the channel must have one session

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
        stall=(240000, 241500),
        gen_args=["--port-counts", "--out-count"],
        check_args=["--stall", "240000-241500", "--overflow", "0,2,3,5"],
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
        known_issue="ch 43 locks four frames after the model, whose VERIFY at symbol 2098 passes by 3 %",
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
        known_issue="an 8PSK channel locks three frames after the model and a roll-off 0.05 "
                    "channel exceeds the SER bound",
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
        name="8psk_phases",
        scen="scen/8psk_phases.txt",
        build="large",
        seed=9,
        tready="always",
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
]

# Unit tests that fail only from random initial state, with a one-line reason.
# The run from all-zero state must still pass, and the unit then reports XFAIL.
UNIT_KNOWN_ISSUES = {}
