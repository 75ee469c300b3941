# Test list
#
# Each top-level test replays one scenario (through the model's generator) or
# one hand-written case directory under dv/tests/cases/. Fields:
#   name         test name, also the TEST= of make sim
#   scen         scenario file, relative to dv/tests/cases/
#   case         hand-written case directory with slots.txt and apb.txt
#   build        default build
#   seed         default seed
#   tready       output TREADY pattern: always, random or stall
#   reset_at     cycle at which a reset in mid-traffic starts, 16 cycles long
#   xcheck       rerun from all-zero and all-one initial state and require the same outputs
#   ci           part of make test
#   known_issue  one-line reason; the test still runs and reports XFAIL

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
        name="qpsk_sps4_small",
        scen="scen/qpsk_sps4.txt",
        build="small",
        seed=5,
        tready="always",
        ci=True,
    ),
]
