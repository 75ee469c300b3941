============
Known issues
============

Each entry is a missed target, a feature not yet built, a failing test or a
weakness found by review, with its reason. A release has all its features and
no known data corruption or hang, so this block is not yet a release.

Features not yet built
======================

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - A ``COMMIT`` in VERIFY or LOCK is applied at once by a restart of the
       channel, not held pending until the next unique word. ``COMMIT_PENDING``
       always reads 0 and no shadow write is refused for a pending commit.
     - The apply tag on the symbol bus and the deterministic upstream switch
       point are not built yet.
   * - Per-channel counters (dropped frames and symbols, slips, unique-word
       misses, losses of lock, symbols out) and the interrupt events.
     - The registers are reserved in the map. The frame sync counts its events
       internally but has no port to the control unit yet. ``irq`` stays low.
   * - A cycle slip inside the unique word is not located by the partial
       correlations. Slips are found from the whole correlation only.
     - Part of the 8PSK work that is not built yet.
   * - BPSK and 8PSK are built into the detectors and the demapper but not run
       at the top level.
     - No scenario with these modulations is in the test list yet.
   * - Formal proofs, coverage, and the full-load and corner-case directed tests
       listed in the test plan.
     - Not written yet.

Missed targets
==============

.. list-table::
   :header-rows: 1

   * - Target
     - Best figure
     - Reason
   * - Target 3, unique-word lock of QPSK at 6 dB and 5% carrier offset within
       3,000 symbols in 95 of 100 trials.
     - 16 of 100 trials in the reference model with the register defaults
       (``python3 -m dv.model.acq --trials 100``). Not run on the RTL.
     - VERIFY needs the residual frequency error below about 0.005 cycles per
       symbol over a 64-symbol unique word, and an early SEARCH hit holds the
       frequency loop for a whole frame. A frame of 256 symbols with a 32-symbol
       unique word, a frequency-loop gain of 2^-7 and ``VERIFY_TH`` 0x40 gave 96
       of 100 in the model. Deciding VERIFY on a frequency-corrected sum of the
       partial correlations gave 99 of 100 in a trial copy of the model.
   * - Cell count. The architecture expects about 55,000 cells and 70
       register-file tiles for the large build.
     - 579,722 cells, 70,381 of them flip-flops, and 75 tiles, from a
       synthesis of this RTL before the last change to the control unit's apply
       timing (``make synth``).
     - Every context array of 4,096 bits or less is kept in flip-flops, and at
       64 channels many arrays sit just below that limit. The multipliers are
       not yet shared or narrowed.
   * - Timing at 333 MHz after layout.
     - Worst setup slack +228.6 ps at the slow corner after synthesis, with
       ideal clock and wires; worst hold slack -102 ps at the fast corner
       before clock tree and hold repair (``make synth``).
     - No placement or routing has been run.

Weaknesses
==========

.. list-table::
   :header-rows: 1

   * - Weakness
     - Reason
   * - The frame sync reads its copy of the next unique-word end in cycle 0 and
       writes it in cycle 10, outside the two-cycle context window.
     - It changes only at a unique-word end, at least 128 symbols apart, so no
       visit can see a stale value. Exact forwarding in every context pipe is
       still to be restored.
   * - The bound ring assertion cannot tell a late write to ring entries 8 to 15
       in the first 16 symbols of a session from the early writes of symbols -8
       to -1.
     - The ring write port carries no session symbol count.
   * - The frequency discriminator saturates its 16-bit powers when the eighth
       power of an 8PSK symbol exceeds about 1.5 ``A_ref``.
     - Reaches the loop only at low Es/N0 with 8PSK.
   * - At 6 dB the frequency discriminator is dominated by rare large values
       while the symbol gain settles, which can push the frequency loop far off.
     - Seen in the reference model (trial seed 4 of the target-3 set).
   * - The output unit's flush-job queue (four entries) can overflow when four
       restarts are pending while a symbol is dropped in every cycle, which
       loses one restart's flush count. Found by the order proof's induction
       step. The harness assumes room in the queue.
     - Not reproduced from reset. Restarts are at least 17 cycles apart, and a
       drop in every cycle needs many channels overflowing at once.
   * - The drop-count property of the output unit is proved only to depth 15
       (``make formal``).
     - Induction and PDR did not close within 300 s.
   * - The ingress AGC can be bypassed without failing the acceptance tests
       (``python3 scripts/bypass.py run``).
     - At -20 dBFS the fixed gain lands within 1 dB of the AGC target. At the
       input levels where the AGC matters, the acquisition of both the RTL and
       the reference model is fragile (lock between 1,068 and 6,188 symbols
       from -22 to -29 dBFS).
   * - Without drop counters the checker cannot tell a legitimate drop to the
       next frame under backpressure from a lost tail of a frame.
     - The per-channel counters are not built yet.
   * - In ``mix64``, channels with roll-off 0.05 differ from the reference
       model (mean LLR difference up to 5.2 steps against a limit of 3), and
       several channels lock more than two frames apart from the model. The
       test is marked as a known issue.
     - Not yet known whether the model or the RTL is at fault.
   * - The unit tests start from Verilator's default initial state, with RAMs
       at zero. Only the top-level tests randomize the initial state and rerun
       from all zeros and all ones.
     - Verilator has no X.
