=========
Test plan
=========

Verification runs at three levels. Unit testbenches check the units whose
arithmetic is hardest to see from the ports against NumPy models written from
the specification. Top-level tests replay NumPy waveforms through a behavioural
channelizer into ``ipk_demod`` and compare the output stream with the
floating-point reference model and with theory. Bound SystemVerilog checkers
watch the ports, the context pipes, the mailboxes and the loop rings in every
simulation.

You run every test of the continuous integration list with ``make test``, and
one test with ``make sim BUILD=large TEST=qpsk_sps4 SEED=1``.

Unit tests
==========

Every unit testbench is built once with Verilator's random initial state and
run twice, from all-zero state and from random state of every flip-flop and
RAM. Both runs must pass, print the same results and write the same files.

.. list-table::
   :header-rows: 1

   * - Unit test
     - What it checks
   * - ``ctx_pipe``
     - Read returns the last write for random slot patterns at any distance,
       fresh bits after reset and restart, flop and macro mappings, 8 and 64
       channels, and every context width that the large build uses
   * - ``lane_row``
     - Lane-masked rows with lanes of equal width, as the ingress uses them,
       against a model, with same-channel write bursts, held writes and reads
       of a held row
   * - ``carrier_mailbox``
     - The carrier back's combined mailbox row, a lane row with lanes of
       unequal width, against two separate mailboxes, 64 channels, random
       posts, reads, takes and restarts, with posts to the row being read and
       reads of one channel in consecutive cycles
   * - ``ingress``
     - Discard rules, epoch stamping, AGC gain sequence against a NumPy model,
       with the acquisition step of the first two blocks of every session.
       Runs of one channel in consecutive cycles of 2 to 9 beats, on enabled,
       disabled and out-of-range channels and across restarts, with the
       accepted samples and the ``SPACING`` events of every channel against the
       model. Switch posts of eight channels in eight consecutive cycles, each
       meeting a read of its own channel and two also meeting a bank 1 word of
       that channel, and a second round back to bank 0, with every switch beat
       on its posted beat
   * - ``decimator``
     - Halfband and anti-alias outputs bit-exact against an integer model for
       every stage count
   * - ``timing_front``
     - NCO and interpolator bit-exact against an integer model, two-sample
       slots at r = 2.0 with +-200 ppm across the NCO wrap, ring use after 16
       symbols, apply points posted 40 symbols ahead, each tag on exactly the
       posted on-time output and the bank flipping there
   * - ``timing_back``
     - Gardner and PI against a NumPy model, ring writes for every on-time
       output, gear posts, no update for outputs without the acquired mark,
       with the level hold or beyond twice ``A_ref``
   * - ``carrier_front``
     - Derotation against a NumPy model, phase steps at the posted symbol, ring
       entries used only after their write in the session (assertion)
   * - ``matched_filter``
     - Filter output and window offset for two-sample slots, symbol gain blocks
       with the acquisition step of block 9, the acquired mark from block 11,
       the level hold after a level step of 15.6 dB
   * - ``carrier_back``
     - Discriminator, phase detector and loop filter against a NumPy model, mode
       and hold posts, a frequency integrator that holds for outputs without the
       acquired mark, and both loops held for outputs with the level hold or
       beyond twice ``A_ref``. Sessions from on-time output 0 with interleaved
       channels hold the 8PSK frequency integrator for outputs 352 to 607 and
       start it at 608, while BPSK and QPSK start at 352, also across a
       ``MODE.MOD`` change, a loss of lock back to frequency mode and the wrap
       of the symbol number.
   * - ``frame_sync``
     - SEARCH, VERIFY and LOCK on framed noisy QPSK and 8PSK, posted steps,
       released frames with the amplitude within one step of 1/16 LSB and the
       noise estimate within 2 units of the model's estimates from the same
       symbols, loss of lock, no search hit before the acquired mark,
       every search-hit note taken on the fourth symbol after the hit
       (assertion), 8PSK and QPSK cycle slips before, inside (at a quarter
       boundary, inside a quarter and in the last quarter) and after the unique
       word, each flagged on exactly one frame, two held commits decided 23 and
       24 symbols before a unique word end (the apply point posted to the
       timing front, the apply reported, and the committed frame length used
       from the apply symbol on), and a held commit armed before a VERIFY
       miss, after which the unique word hit before the apply symbol must lock.
       The carrier handover runs on every channel, and a fourth instance takes
       its cases: a missed first refinement word, two slips two unique words
       apart in Track, the level hold in the second refinement word and just
       after it (once before a found and once before a missed unique word),
       saturated outputs in the VERIFY unique word, a hold between
       the words that must not count, a frequency ramp of one cycle per frame
       that the phase loop misses, the direct handover at ``FRAME_LEN`` 512,
       8PSK at ``FRAME_LEN`` 512, and a phase jump inside the VERIFY unique
       word that leaves a whole turn to resolve. A held commit that applies
       right after the VERIFY unique word restarts the refinement, and one
       that moves ``FRAME_LEN`` beyond the limits in Track keeps two slips in
       a row from restarting it. Each case
       must take its planned handover steps in the vector generator, and the
       handover checker asserts the stage rules.
       A fifth instance takes framing shifts of one and two symbols in LOCK
       (moved early and late with the frame after the miss withheld, a missing
       unique word withheld with no move, a move held back by a commit a frame
       ahead and made at the next miss, a move after a commit applied at
       ``E + 1``, a loss of lock at ``MISS_LIMIT`` 1, a 16-symbol unique word
       whose misses are all withheld with no move, and a symbol dropped inside
       a unique word that is still found, whose jump does not count).
   * - ``demapper``
     - LLRs against float max-log LLRs within one step
   * - ``output``
     - FIFO order under random backpressure, overflow and drop to the next
       frame, restart flush, six restarts 18 cycles apart while a symbol is
       dropped in every cycle with the drop totals checked
   * - ``control``
     - Register reset values, access types, PSLVERR cases, apply sequencing,
       restart refusal, coefficient-set refusal, held commits in VERIFY and
       LOCK (words to the new bank, no restart, frame sync notice in the
       completing cycle), shadow writes, commits and coefficient writes
       refused while a commit is pending, ``COMMIT_PENDING`` held from the
       apply symbol to the switch beat, a commit that changes ``SPS`` (its
       session's epoch, restart pulse and 256-cycle rule), cancel by restart,
       coefficient writes refused for the active and committed sets of a
       disabled channel whose commit is still pending, a restart whose access
       phase meets sessions of other channels in consecutive cycles (17 in
       the large build, 7 in the small), a commit in SEARCH that waits for
       three such sessions while its own channel moves to LOCK and is still
       applied by a restart, the 256-cycle rule after 18
       restarts and sessions within 18 cycles, and the per-channel
       counters, status registers and interrupts against a model, with events
       of every source in one cycle, events of one channel in every cycle
       while its counters are read, a W1C write that meets an event of its
       bit, and a reset in mid-traffic. A held commit on a locked channel and
       an enable rise on a disabled one each meet a reset of 16 cycles from
       every access cycle 1 to 14 of their stall, with the request held
       through the reset. Each must complete in the first cycle after the
       reset with ``PSLVERR``, start no restart, word or notice, and leave
       ``CTRL`` and ``STATUS`` reading 0, and the shadow, coefficient and
       ``CTRL.ENABLE`` writes after it must be taken and applied

Most unit tests drive several interleaved channels, one channel on every
second cycle, and a restart in mid-traffic, and check that a channel's output
is the same alone and among others.

Top-level tests
===============

.. list-table::
   :header-rows: 1

   * - Test
     - Scenario
     - Pass criteria
   * - ``qpsk_sps4``
     - One QPSK channel at 4.0 samples per symbol, roll-off 0.20, Es/N0 10 dB,
       carrier offset 0.031, 200 ppm, every second slot
     - Comparison with the reference model and the SER bound of the
       specification
   * - ``qpsk_sps37``
     - The same at 3.7 samples per symbol (anti-alias filter in use)
     - As above
   * - ``qpsk_hb1``, ``qpsk_hb2``, ``qpsk_hb3``
     - One QPSK channel at 6, 12 and 24 samples per symbol (one, two and three
       halfband stages), also at 6 and 12 on the small build
     - As above
   * - ``bpsk_sps4``, ``8psk_sps4``
     - ``qpsk_sps4`` with BPSK at 10 dB and 8PSK at 16 dB
     - As above
   * - ``8psk_phases``
     - Eight 8PSK channels at 14 dB, carrier phases 5 + 45k degrees
     - As above for every channel, no slip flag, and the first released frame
       within the frame bound
   * - ``8psk_phases_small``
     - ``8psk_phases`` on the small build
     - As ``8psk_phases``, and every channel's ``SLIPS`` reads 0
   * - ``acq_8psk_reset``
     - 64 8PSK channels with ``ACQ`` at its reset value, whose ``FLL_GAIN``
       is the QPSK one, at Es/N0 13 to 16 dB, carrier offsets within +-0.03,
       2.0 to 4.0 samples per symbol, roll-off 0.20 and 0.35, +-200 ppm,
       ``UW_LEN`` 32 and ``FRAME_LEN`` 128
     - As above with the rule for parted acquisitions, lock within 2,000
       symbols of the session start in the RTL and the model, and ``STATUS``
       read as LOCK at symbol 2,000 of every channel. A channel that is not
       locked there is named with its ``STATUS`` and ``FREQ``.
   * - ``acq_8psk_reset_seed9``
     - ``acq_8psk_reset`` at seed 9. It is not in the continuous-integration
       list, because channel 15 releases a frame that matches no transmitted
       frame (see the known issues)
     - As ``acq_8psk_reset``
   * - ``acq_8psk_edge1`` to ``acq_8psk_edge8``
     - 1,040 acquisitions of 8PSK with ``ACQ`` at its reset value, at carrier
       offsets of 0.04 to 0.05 of either sign. Eight channels of the small
       build take every slot in turn, and each is restarted every 3,100
       symbols with a new carrier offset, Es/N0 (16 or 25 dB), symbol clock
       offset (within +-200 ppm) and carrier phase. The 64 channels of the
       eight scenarios lie at 2.0 to 4.0 samples per symbol, half at roll-off
       0.20 and half at 0.35, with ``UW_LEN`` 32 and ``FRAME_LEN`` 128. The
       scenarios are written by ``scripts/gen_acq_edge.py``.
     - As ``acq_8psk_reset`` with every session held to the lock bound of
       3,000 symbols and read as LOCK at its symbol 3,000. A session that is
       not locked there is named with its scenario line, ``STATUS`` and
       ``FREQ``. The bound is the acquisition time of target 3, which holds
       for QPSK at 6 dB, below its SER 1e-2 point. No target states one for
       8PSK, and these channels lie 2.4 dB and more above theirs.
   * - ``uw_slip``
     - Three 8PSK channels on every fourth slot at 16 dB, with a slip of 45
       degrees 15 symbols before a unique word, at its quarter boundary 32 and
       15 symbols after it, then of -45 degrees at the same places four frames
       later, the one inside the word at symbol 40. A fourth channel, QPSK,
       slips by 90 degrees at quarter boundary 48 and by -90 degrees at
       boundary 16 of the same words.
     - As above, every frame within the frame bound, full delivery, the slip
       flag on exactly the first frame after each slip's next unique word, and
       every channel's ``SLIPS`` reads 2
   * - ``uw_slip_bp``
     - ``uw_slip`` under random backpressure, which overflows the output
       FIFOs
     - As ``uw_slip`` except full delivery, exactly the frames that the
       prediction from the ``m_axis_tready`` pattern cuts are cut (see Cuts
       under random backpressure), and ``DROP_FRAMES`` and ``DROP_SYMBOLS``
       equal to the frames and symbols cut
   * - ``timing_slip``
     - Four channels of the small build on every fourth slot, two QPSK and one
       8PSK at 16 dB and one BPSK at 12 dB, locked for about 1,500 symbols
       when the transmitter moves the next frame start by one symbol (scenario
       key ``shift``), later on channels 0 and 2 and earlier on channels 1 and
       3. Channel 2 has ``MISS_LIMIT`` 5, the others 3.
     - As above, every released frame aligned with its transmitted frame and
       within the frame bound, full delivery, counters equal to the model's,
       and ``UW_MISSES`` 1 and ``LOSSES`` 0 on every channel, because the
       frame sync finds the moved unique word beside its expected end. The
       generation first checks the generator itself (see Generator and
       placement checks).
   * - ``timing_slip_commit``
     - Channels 0 and 1 of ``timing_slip``, each with ``LLR_SHIFT`` committed
       about 300 symbols before the moved unique word ends, so that the
       commit's apply symbol follows that word
     - As ``timing_slip``, with ``UW_MISSES`` 1. A commit that applies right
       after the missed word does not hold the move back (see the
       specification, Frame sync), so the frame timing moves at that miss and
       the next word is found. The generation fails unless the model's commit
       applies right after its first miss.
   * - ``handover_step_frame``
     - Four QPSK channels at Es/N0 10 dB, carrier offsets up to 0.031, 200 ppm,
       ``UW_LEN`` 32 and ``FRAME_LEN`` 256, with a 30 dB step of the input
       level 61 or 110 symbols after the end of the unique word that moves the
       channel into LOCK (channels 0 and 1) or of the word after it (channels
       2 and 3), up from -35 dBFS on channels 0 and 2 and down from -5 dBFS on
       channels 1 and 3
     - As ``input_step_30db``, with full delivery, every frame outside the
       1,024 symbols after the steps within the frame bound, no slip flag in
       the RTL or the model, the counters equal to the model's, so ``SLIPS``
       reads 0, and ``LOSSES`` 0, since the channel must stay in LOCK.
   * - ``handover_step_word``
     - The channels of ``handover_step_frame`` with the step inside the first
       unique word after the lock (channels 0 and 1, in its middle) or inside
       the second (channel 2 in its first quarter, channel 3 in its last)
     - As ``handover_step_frame``.
   * - ``handover_dip``
     - The channels of ``handover_step_frame`` at a constant level, channel 2
       8PSK at 16 dB and channel 3 BPSK, with Es/N0 at -10 dB over exactly the
       first unique word after the lock (channels 0 and 2) or the second
       (channels 1 and 3), so that the word is missed
     - As ``handover_step_frame`` with no settling window.
   * - ``mod_change``
     - Sixteen channels at 16 dB committing a new modulation in LOCK: 8PSK to
       QPSK from the eight carrier phases 5 + 45k degrees, and QPSK to BPSK
       and QPSK to 8PSK from the four phases 10 + 90k degrees
     - As above, full delivery, every frame within the frame bound, the
       modulation field of every frame equal to the transmitted one, and no
       slip flag
   * - ``sps_change``
     - A QPSK channel on every second slot committing 5.0 instead of 3.0
       samples per symbol in LOCK, among channels that start, stop and
       restart, then the same channel among other channels with other events
     - As above for every channel that releases frames, with the rule for
       parted timing loops (see Parted loops and acquisitions), full delivery,
       and the channel's output bit-identical in both runs
   * - ``qpsk_sps2_blt10``
     - One QPSK channel at 2.0 samples per symbol and -200 ppm on every second
       slot, both loops at BLT 0.01
     - As above, and the ring assertions stay silent
   * - ``qpsk_reenable``
     - A locked QPSK channel disabled and enabled again
     - As above, and no frame released between the enable and the new lock
   * - ``commit_lock``
     - A locked QPSK channel whose ``LLR_SHIFT`` and ``MISS_LIMIT`` are
       committed twice in LOCK, each commit held for the next unique word
     - As ``qpsk_sps4``, and every frame released, since a held commit does
       not restart the channel
   * - ``qpsk_sps4_small``
     - ``qpsk_sps4`` on the small build
     - As ``qpsk_sps4``
   * - ``level_low``, ``level_high``
     - ``qpsk_sps4`` at -45 and -3 dBFS, the ends of the specified input range,
       for 60,000 cycles
     - As ``qpsk_sps4``, lock within 3,000 symbols of the session start, and
       ``AGC_GAIN`` read at the end within 8 steps of the model (the bounds of
       the specification for the input level). The RTL's lock is the unique
       word that lies as many frames before its first released frame as the
       model's lock word lies before the model's, because the carrier
       handover withholds the same frames in both
   * - ``input_step_30db``
     - ``qpsk_sps4`` at -35 dBFS, stepped to -5 dBFS at cycle 40,000 and back
       at cycle 80,000
     - As ``level_low``, with ``AGC_GAIN`` also read just before each step, no
       frame of the model missing, and the SER bound applied outside the
       1,024 symbols after each step
   * - ``nco_wrap``
     - Two channels at exactly 2.0 samples per symbol on alternate slots, at
       +200 and -200 ppm, for about 40 NCO wraps each
     - Comparison with the model, and every released symbol delivered
   * - ``iso8``, ``iso64``
     - One channel at every second slot, at 1.9996 samples per symbol, while
       the other channels start, stop and restart, then the same channel alone
     - The channel's output is bit-identical in both runs
   * - ``restart_bp``
     - A channel on every second slot restarted after lock under random
       backpressure, then the same channel started clean at the restart cycle
     - The restarted session's output is bit-identical to the clean start
   * - ``full8``, ``full64``
     - Every input slot filled by channels at 1.9996 samples per symbol
       (target 1)
     - ``IN_ACCEPTED`` and ``IN_DISCARDED`` read at the end equal the model,
       and every symbol the model releases is delivered
   * - ``mix_ratios``
     - One channel of each decimation class, with 2.0 samples per symbol at
       +200 and -200 ppm
     - Comparison with the model, input counters and full delivery
   * - ``mix8``, ``mix64``
     - 8 and 64 QPSK channels of mixed ratios and roll-offs, every slot filled
     - Comparison with the model for every channel
   * - ``mix64_blt``
     - ``mix64`` with ``blt_t=0.002`` typed on its roll-off 0.05 channels,
       which is now also their default, so the run equals ``mix64``
     - As ``mix64``, with the rule for parted acquisitions and a lock bound of
       3,000 symbols
   * - ``stall_restart``
     - ``m_axis_tready`` low for 1,500 cycles while two channels restart
     - Per-channel order, frames after a drop start at a frame start, full
       frames away from the stall, an overflow on four channels and no loss on
       the slow ones, ``IN_ACCEPTED``, ``IN_DISCARDED`` and ``OUT_SYMBOLS``
       exact
   * - ``stall_restart_drops``
     - ``stall_restart`` with ``DROP_FRAMES`` and ``DROP_SYMBOLS`` of every
       channel read once the output has drained
     - As ``stall_restart``, and both counters equal to the frames and symbols
       that the output lacks against the model (see below)
   * - ``fifo_overflow``
     - ``m_axis_tready`` low for 1,200 cycles three times while channel 0 sends
       a symbol every 8 cycles and channels 1 to 3 one every 96 or 128 cycles.
       The stalls cut a frame in mid-frame, cover a frame start, and begin just
       before a frame start.
     - Channel 0 loses frames at every stall and nowhere else, the frames lost at
       one stall are consecutive, only the first keeps a prefix, and that prefix
       is the start of the model's frame. Channels 1 to 3 lose nothing and pass
       the comparison with the model. ``DROP_FRAMES`` and ``DROP_SYMBOLS`` equal
       the output's losses, and the check rejects seven faulty copies of channel
       0's output.
   * - ``restart_beat``
     - A restart write whose first access cycle carries a beat of the channel
     - The beat is accepted and counted in the old session
   * - ``ser_short``
     - Target 2 on 20,000 symbols per point: BPSK, QPSK and 8PSK at 2.0, 3.7 and
       7.98 samples per symbol and 8PSK at 15.9, roll-off 0.20, 200 ppm
     - As above, and the statistical bound on the loss described below
   * - ``restart_first``
     - A restart write whose channel has its first beat after the hold-off in
       cycle ``t + 17``, in which a second restart of the channel also starts
     - The beat starts the new session, the beats of cycles ``t + 1`` to
       ``t + 16`` are discarded (``IN_ACCEPTED`` and ``IN_DISCARDED`` exact),
       the second restart is refused, ``CTRL`` reads 1, and the comparison with
       the model and full delivery pass
   * - ``restart_post``
     - Two restarts of a channel 260 cycles apart, the first 14 cycles after
       the model's frame sync has locked the channel and 7 cycles before the
       carrier front reaches the posted symbol, then the same channel started
       clean at the second restart
     - The session after the second restart is bit-identical to the clean
       start, so no post of the first session acts later, ``IN_ACCEPTED`` and
       ``IN_DISCARDED`` are exact
   * - ``commit_uw``
     - ``LLR_SHIFT`` committed in LOCK on three channels so that the first
       symbol that the commit reaches at the frame sync is 25, 24 and 23
       symbols before a unique-word end, and ``MOD`` committed in mid-frame on
       a fourth channel whose transmitter changes to 8PSK at the next frame.
       Each commit write is followed at once by a shadow write, a second
       commit and reads of ``MODE`` and ``STATUS``.
     - The first frame with the new ``LLR_SHIFT`` is the one after that unique
       word on the first two channels and one frame later on the third, and
       the fourth channel's frames carry the transmitted modulation. Every
       frame is held to a mean LLR difference of 6 steps. The shadow write and the
       second commit are refused, ``MODE`` keeps the committed value, and
       ``COMMIT_PENDING`` reads 1 after the write and 0 at the end of the run.
       ``IN_ACCEPTED`` and ``IN_DISCARDED`` are exact, so no commit discards a
       beat.
   * - ``commit_sps``
     - ``SPS`` committed in LOCK, then the same channel started clean at the
       switch beat ``s_A`` that the reference model computes
     - The session that the commit starts is bit-identical to the clean start,
       ``IN_ACCEPTED`` and ``IN_DISCARDED`` are exact, and the comparison with
       the model and full delivery pass
   * - ``apply_rows``
     - A channel on every second slot commits a new ``SPS`` and new loop gains
       in SEARCH, which applies them by a restart whose first beat of the new
       session comes in cycle ``t + 17``, then the same channel started clean
       with the committed fields at that beat
     - The session after the apply is bit-identical to the clean start,
       ``IN_ACCEPTED`` and ``IN_DISCARDED`` are exact, and the comparison with
       the model and full delivery pass
   * - ``commit_rows``
     - A channel on every second slot commits a new ``SPS`` and new loop gains
       in LOCK, so that the commit write copies the configuration words while
       the channel's beats read them, then the same channel started clean with
       the committed fields at the switch beat that the model computes
     - The session that the commit starts is bit-identical to the clean start,
       ``IN_ACCEPTED`` and ``IN_DISCARDED`` are exact, and the comparison with
       the model and full delivery pass
   * - ``input_spacing``
     - Twenty-four channels of the large build share three of every four slots
       and channel 40 takes the fourth. Channels 0, 5, 12, 23 and 40 send
       bursts of 2 to 8 beats in consecutive cycles, in acquisition and in
       LOCK, whose even beats carry full-scale noise. The same run without the
       bursts follows.
     - Every channel's output is bit-identical in both runs, so the discarded
       beats change no channel and the accepted odd beats of a burst continue
       their channel. ``SPACING`` is set on exactly the five channels, ``irq``
       rises within three cycles of a discarded beat of channel 5 with only
       its ``SPACING`` enabled, both before and after a clearing write, and
       ``IRQ_CHANNELS0``, ``DISCARD`` and ``IN_DISCARDED`` follow the first
       burst. ``IN_ACCEPTED`` and ``IN_DISCARDED`` are exact at the end, and
       the comparison with the model and full delivery pass.
   * - ``restart_bus``
     - Channels 0 to 6 of the small build send the same waveform from the same
       beat and commit a new ``SPS`` in LOCK, so their switch beats fall in
       seven consecutive cycles. Channel 7 is restarted with its access phase
       in the third of them. The same channel 7 started clean at the beat that
       the model gives follows.
     - The apply waits for the sessions, and the restarted session is
       bit-identical to the clean start. Every other session passes the
       comparison with the model and full delivery, ``IN_ACCEPTED`` and
       ``IN_DISCARDED`` are exact, and the control checker's bound on the
       restart pulse holds.
   * - ``restart_table``
     - Twenty channels of the large build send the same waveform from the same
       beat and commit a new ``SPS`` in LOCK, so their sessions fall in twenty
       consecutive cycles, 57 to 188 cycles after APB restarts of three other
       channels. The sessions of channels 13 to 19 each follow 16 restarts or
       sessions within 256 cycles. Each of these channels is restarted 109 to
       199 cycles after its switch beat. Channel 0 started clean at the switch
       beat follows.
     - Every restart is refused with ``PSLVERR`` after a ``STATUS`` read with
       ``RESTART_BUSY`` at 1, which reads 0 again 256 cycles after the last
       switch beat. Every session at a switch beat is bit-identical to the
       clean start, so no sample of an older epoch counts in it, and the
       comparison with the model and full delivery pass.
   * - ``switch_posts``
     - Channels 0 to 7 of the large build send the same waveform from the same
       beat and commit a new ``SPS`` in LOCK. Ten channels share the slots, so
       the switch posts reach the ingress in eight consecutive cycles, each in
       the cycle of a beat of its own channel. A commit write of channel 8
       copies its configuration words over the same cycles. Channel 0 started
       clean at the switch beat follows.
     - Every one of the eight sessions is bit-identical to the clean start, so
       no post is lost and every channel switches at its beat. The ingress
       checker finds no lost post, and the comparison with the model, full
       delivery and the input counters pass.
   * - ``reset_apb``
     - Register reset values, an unmapped address, an APB access and an input
       beat in the first cycle after reset
     - Read data and PSLVERR as specified
   * - ``reset_mid``
     - A global reset in mid-traffic
     - No beat counted during reset, an APB access and an input beat in the
       first cycle after it, the beat counted as discarded
   * - ``regs_map``, ``regs_map_small``
     - Every register of every channel and every coefficient, on each build:
       reset values, writes to read-only registers, shadow registers with
       distinct values per channel, reserved bits and address bits ``[1:0]``,
       read-write enables, ``CTRL`` bits that read 0, write-one-to-clear
       status, every kind of unmapped address, writes with a strobe low,
       restarts, commits and enable rises inside and at the edge of the
       256-cycle guard, and coefficient writes to sets that an enabled channel
       selects. Beats of disabled channels and of channels beyond ``NUM_CH``
       are discarded. Every register is read again at the end.
     - Read data under each register's defined bits, ``PSLVERR``, ``irq`` and
       the ``DISCARD`` and ``REFUSED`` events as specified, and ``irq``
       changed within three cycles of each ``IRQ_ENABLE`` or ``IRQ_STATUS``
       write and refused transfer that changes it, and not in the write's own
       access cycle
   * - ``irq``, ``irq_large``
     - One QPSK channel (channel 0 on the small build, 40 on the large one)
       that locks, meets a 90-degree phase step on a unique word (a slip),
       loses lock to a noise burst with ``MISS_LIMIT`` 1, is restarted and
       locks again, then is switched off while its beats continue. A refused
       access, and a reset while ``irq`` is high, end the run.
     - ``CH_IRQ_STATUS``, ``IRQ_CHANNELS0`` or ``IRQ_CHANNELS1`` and
       ``IRQ_STATUS`` after each of the model's events, gating by both
       enables, write-one-to-clear, the counters, ``irq`` low during reset and
       every register cleared after it, and the comparison with the model.
       Every enable write, clearing write and refused transfer that changes
       ``irq`` must change it within three cycles.
   * - ``irq_timing``
     - Discarded beats of disabled channels and refused transfers, with
       ``IRQ_ENABLE`` and ``IRQ_STATUS`` written around them, then a clearing
       write of ``DISCARD`` with a discarded beat at every offset from 8 cycles
       before its access cycle to 3 cycles after it
     - ``irq`` keeps its level in the cycle of the cause and has the new one
       from three cycles after it, for a discarded beat, a refused transfer
       and enable and clearing writes. In the sweep, ``irq`` is high in at
       least one cycle after every beat, so an event that meets the write is
       never lost, ``DISCARD`` reads 1 for every beat in or after the access
       cycle and 0 for every beat 4 or more cycles before it
   * - ``read_carry``
     - A discarded beat in every cycle for 196,908 cycles, with
       ``IN_DISCARDED`` read back to back across the counts 0x100, 0x1000,
       0x10000, 0x20000 and 0x30000, every 2 cycles and every 3 cycles
     - Every read lies between the beats up to 8 cycles before its setup
       phase and the beats up to its access phase, so a read whose halves come
       from different cycles of a carry fails. ``IN_ACCEPTED`` stays 0
   * - ``agc_limit``
     - One channel on every second slot with ``AGC_TARGET`` 0xFF and random
       signs at full scale on I and Q, restarted at cycle 8,200 and lowered to
       8,192 at cycle 12,000, so that the gain leaves the limit
     - ``AGC_GAIN`` reads 0 after the enable and after the restart, exactly
       -512 (the limit of -8) wherever the model is at the limit, and
       otherwise within 8 steps of the model's gain as for the input level
       tests. The test hits the cover point ``c_gain_min``, and no output
       beat leaves
   * - ``agc_zero_power``
     - ``agc_limit`` with the level lowered to 1,448, so that every output
       sample at the limit rounds to 0 and the block power is 0
     - As ``agc_limit``. Without the zero-power rule of the AGC (a log2 of
       -8 in place of 0) the read in block 10 is 8 steps above the bound
   * - ``status_run``, ``status_run_seed5``
     - One QPSK channel at -30 dBFS, Es/N0 10 dB, carrier offset 0.031 and
       200 ppm on every second slot, restarted at cycle 70,000 after lock, at
       seeds 6 and 5. At seed 5 the RTL's second session releases its first
       frame one frame after the model's.
     - ``AGC_GAIN`` every 3,000 cycles within 8 steps of the model.
       ``STATUS``, ``NOISE`` and ``FREQ`` in mid-frame from the third unique
       word after each lock, with ``STATUS`` in LOCK with phase tracking,
       ``FREQ`` within the bound of the specification's comparison with the
       model and ``NOISE`` judged as described under NOISE reads.
       ``RESTART_BUSY`` at 1 in reads 18 and 255 cycles after the enable's
       access phase and at 0 in a read 296 cycles after it, the read at 255
       placed in exactly that cycle. From
       the restart on, ``STATUS``, ``FREQ``, ``NOISE`` and ``AGC_GAIN`` at 0
       in four reads over the 300 cycles after the restart's hold, except
       ``RESTART_BUSY``, which reads 1 in the first three and 0 in the last,
       and ``RESTART_BUSY`` at 0 in a read exactly 256 cycles after the
       restart's access phase. The comparison with the model with full
       delivery, with the first frame of each session within two frames of
       the model's.
   * - ``status_sps2``
     - ``status_run`` with the channel at exactly 2.0 samples per symbol,
       whose timing NCO crosses its wrap about every 2,500 symbols, carrier
       offset -0.018, Es/N0 28 dB, ``UW_LEN`` 64 and ``FRAME_LEN`` 128, at
       seed 2. It is not in the continuous-integration list, because four
       ``NOISE`` reads fail (see the known issues)
     - As ``status_run``
   * - ``drop_irq``
     - ``stall_restart`` with ``DROP`` enabled on the channels that do not
       restart
     - ``DROP`` set on exactly the four channels that overflow, ``irq`` and
       ``IRQ_CHANNELS0`` following it, drop counters 0 on the slow channels,
       and the comparison of ``stall_restart``
   * - ``commit_pending``
     - A commit in LOCK, about 2,500 cycles ahead of the next unique word
     - ``COMMIT_PENDING`` reads 1 and shadow writes are refused until the switch
       beat after the unique word, then 0 and taken, and the comparison with the
       model
   * - ``counters8``, ``counters64``
     - ``mix8`` and ``mix64`` with every channel's counters read once the
       output has drained
     - ``SLIPS``, ``UW_MISSES`` and ``LOSSES`` equal the model's events,
       ``SYMBOLS_OUT`` equals the beats of the channel seen at the port, drops
       are 0, and ``CH_IRQ_STATUS`` holds exactly the model's events
   * - ``reset_traffic``
     - A global reset while three channels are locked and two of them have
       symbols waiting behind a stalled output, with a beat and a read of
       ``CTRL`` in the first cycle after it, then every channel configured and
       enabled again. The channels use frames of 256 symbols, so that the
       frames withheld by the carrier handover end before the reset
     - ``CTRL``, ``MODE`` and ``IN_ACCEPTED`` read their reset values, the
       frames before the reset are delivered in full except the one that the
       reset cuts, the new sessions pass the comparison with the model and full
       delivery, ``IN_ACCEPTED`` and ``IN_DISCARDED`` count only beats after
       the reset, and the outputs are the same from random, all-zero and
       all-one initial state
   * - ``reset_held``, ``reset_held_large``
     - Channel 5, QPSK at 2.25 samples per symbol, Es/N0 25 dB, ``UW_LEN`` 32
       and ``FRAME_LEN`` 128 on every second slot, reset five times. Before
       each of the first three resets a write of ``CTRL`` sets up and stays in
       its access phase through the reset: a held commit (0x5) in LOCK with
       the carrier held (``STATUS`` 0x302), a held commit in phase tracking
       (0x202), and an enable rise (0x1) after the channel was switched off.
       The resets start in access cycles 1, 14 and 6 of these writes on the
       small build and 14, 1 and 9 on the large one. A read of ``CTRL`` sets
       up in the last cycle of the fourth reset, and the program's first read
       sets up in the first cycle after the fifth. Every channel is
       configured and enabled again after each reset.
     - Each held write completes in the first cycle after its reset with
       ``PSLVERR``, never before the reset. ``CTRL`` and ``STATUS`` read 0
       after it, the coefficient, shadow and enable writes that follow are
       accepted. The read set up in the last reset cycle completes in the
       first cycle after it with ``PSLVERR`` and data 0, and the read set up
       in the first cycle after the fifth reset returns the reset value of
       ``STATUS`` without ``PSLVERR``. Every session passes the comparison with
       the model and full delivery, and ``IN_ACCEPTED`` and ``IN_DISCARDED``
       are exact
   * - ``noise_high``, ``noise_high_large``
     - Two QPSK channels at 2.25 and 2.4 samples per symbol, roll-off 0.20,
       carrier offsets +0.012 and -0.017, Es/N0 25 and 23 dB, ``FRAME_LEN``
       128 with ``UW_LEN`` 32 and 64, the other registers at their reset
       values. From six unique words after the model's lock, ``STATUS`` and
       ``NOISE`` of each channel are read in mid-frame about every 2,500
       cycles, at least 60 times per channel
     - ``STATUS`` reads LOCK with phase tracking, and ``NOISE`` is judged as
       described under NOISE reads. The run lists every read out of bound
       before it fails

Parted loops and acquisitions
-----------------------------

The specification's comparison with the reference model judges two cases
against the transmitted symbols. With ``--parted-timing`` the checker reads
``track.txt`` of the tracking probe (``track=True`` in the test list builds the
testbench with it) and the model's on-time instants from ``traces.npz``, and
takes a frame of the model's as parted when the instants of one of its symbols
lie more than 0.1 of a symbol apart. A parted frame is left out of the mean LLR
difference and must reach 99.5% bit agreement at 10 dB or more, and the symbol
errors over the parted frames of the channel must meet the error bound. A run
without the trace fails. In ``sps_change`` the other channels' instants stay
within 0.023 of a symbol of the model's, and channel 2's part by up to 0.28.

With ``--parted-acquisition`` and ``--lock-by`` the checker takes the frames
that only one side released ahead of the first frame both released in a
session. It aligns each with the transmitted frames and holds it to the frame
bound, and requires both locks within the bound. Sessions other than the first
are held to the lock bound only with ``--every-session``.

NOISE reads
-----------

``dv.tests.status_checks`` and ``dv.tests.noise_checks`` place each ``NOISE``
read half a frame after the end of the unique word it belongs to, so that it
falls between that word's update and the next one at any ``FRAME_LEN``. The
testbench only logs these reads to ``apb_reads.txt``. The generator writes the
bound of each read, with its channel, session and unique word, to
``noise_reads.json``, and the checker judges every read after the run. A read
passes when it lies from ``ceil(2^(-6/64) s - 2)`` to ``floor(2^(6/64) s +
2)``, where ``s`` is the model's ``sigma2`` of the word in units of ``A_ref^2
/ 2^12``.

For a read out of bound the checker takes the on-time instants of the word's
``UW_LEN`` symbols from ``track.txt`` and ``traces.npz``, as the rule for
parted loops does. When the RTL's and the model's instants lie more than 0.1
of a symbol apart at one of these symbols, the read is printed as exempt with
that distance. Otherwise it fails. The specification exempts every word
during which the timing NCO crosses its wrap at a ratio after decimation near 2.0,
which includes words whose instants part by less, and the checker does not
yet follow it (see the known issues). A read out of
bound also fails when the run has no probe trace or the probe lacks a symbol
of the word, and a read missing from ``apb_reads.txt`` fails. The tests that
use these modules therefore set ``track=True``. Over the unique words that
``status_run``, ``status_run_seed5``, ``status_sps2``, ``noise_high`` and
``noise_high_large`` read at their own seeds, the instants part by at most
0.057 of a symbol, so no read has been exempt.

Cuts under random backpressure
------------------------------

With ``--tready-cuts`` the checker draws the testbench's random
``m_axis_tready`` pattern from the run's seed and fails unless the pattern is
high at every output beat of the run. It feeds the model's symbols, delayed by
the shortest delay from the model's cycle to the port seen in the run, into
16-entry FIFOs with a drop to the next frame start, served in round-robin order
in every ready cycle. The FIFO write cycle is not specified, so the prediction
is repeated with the delay shortened by up to 6 cycles and with the write of a
cycle placed before and after its read. A frame cut in every variant must be
cut and a frame whole in every variant must be delivered whole. Any other frame
is printed and may go either way. In ``uw_slip_bp`` the prediction cuts frames
6 and 7 of every channel, as the RTL does, and leaves one frame open.

The frame bound of ``--frame-bound`` is the specification's symbol error bound
``lambda + 3 sqrt(lambda) + 3`` applied to one frame, with ``lambda`` taken
over that frame's own symbols at the lowest Es/N0 of its payload. For a
448-symbol payload at 16 dB it allows 5.8 errors with 8PSK and 3.0 with QPSK
or BPSK, so a frame demapped with the wrong modulation or a wrong phase
ambiguity fails it. The payload's Es/N0 is used so that a dip over the unique
word does not loosen the bound of the payload behind it. Frames that overlap a
settling window of ``--ser-skip`` are left out of the frame bound as they are
of the error rate bound. A frame that matches no transmitted frame is also
tried one and two symbols either way, and the checker names the frame and the
shift that it matches.

``make test`` runs the unit tests and the top-level tests marked for
continuous integration (``ci=True`` in ``dv/tests/tests.py``). ``mix64``,
``mix64_blt``, ``counters64``, ``full64`` and ``iso64`` take several minutes each and run on
request with ``make sim``. The shift and handover tests take 10 to 20 seconds
each once the small testbench is built.

The register tests take their expected values from the specification and the
reference model. ``dv/tests/regs_map.py`` writes the ``regs_map`` program for
the build and seed. The scenario tests add their reads through ``dv.model.gen
--checks`` with the modules ``dv.tests.irq_checks``, ``dv.tests.drop_checks``,
``dv.tests.commit_checks`` and ``dv.tests.counters``, which place each read
from the cycles of the model's events, three frames after a lock.
``dv.tests.spacing_checks`` places the reads and ``irq`` checks of
``input_spacing`` around the bursts, and ``dv.tests.restart_table_checks``
the refused restarts of ``restart_table`` after the model's switch beats.
``dv.tests.crowd_checks`` adds no read. It fails the generation of
``restart_bus``, ``restart_table`` and ``switch_posts`` when the model no
longer places at least seven switch beats, and seven of the beats that the
switch posts come from, in consecutive cycles.

A test with an ``alone`` scenario runs that scenario after the test and compares
the channel's output beats, in order and without their cycles, with those of
the alone run (``python3 -m dv.isolation``). Both sessions must start at the
same beat of the channel and receive the same accepted samples from there on.
The channels that send the same waveform (scenario key ``wave``) in
``restart_table`` and ``switch_posts`` are each compared with one clean start
of channel 0.
``dv.tests.status_checks`` adds the reads of ``status_run`` and ``status_sps2``,
``dv.tests.noise_checks`` those of ``noise_high`` and
``dv.tests.reset_hold_checks`` the held writes and reads of ``reset_held``, and
``dv/tests/irq_timing.py``, ``dv/tests/read_carry.py`` and
``dv/tests/agc_limit.py`` write their own programs.

An ``irq`` line of ``apb.txt`` takes one of three forms. ``C IRQ L`` samples
``irq`` at cycle ``C`` or later, at least four cycles after the last transfer.
``C IRQ L 3`` requires ``irq`` at the other level in the access cycle of the
last transfer and at level ``L`` in every cycle from three cycles after it, and
``C IRQ L 3 D`` does the same with cycle ``D`` (a discarded beat) as the cause.
``C IRQ_SEEN D`` requires ``irq`` high in at least one cycle from cycle ``D``
on. The testbench keeps ``irq`` of the last 256 cycles for these checks. The
testbench stops at the first mismatch. With ``--keep-going``
(``python3 dv/run.py sim --build small --test irq --seed 12 --keep-going``)
it lists every mismatch and runs to the end of its input, the checks after
the simulation still run, and the test fails at the end.
A test with ``keep_going=True`` in the test list always runs this way.

A read or write line may end in one of two words that place it against a
reset. With ``span`` the transfer sets up in exactly its cycle and holds
``PSEL``, ``PENABLE`` and its address and data through the reset, as a master
outside the reset does. It must not complete before the reset and must
complete in the first cycle after it. With ``reset_setup`` the setup phase
lies in the last cycle of a reset and the access phase in the first cycle
after it. The ``reset_at`` field of the test list takes one cycle or a list
of cycles, each the start of a reset of 16 cycles, and ``dv.model.gen`` takes
``--reset-at`` once per reset.

Generator and placement checks
------------------------------

``dv.tests.shift_checks`` tests the generator before ``timing_slip`` and
``timing_slip_commit`` run. For every channel with a ``shift`` it generates
the channel again without the shift and requires the frame starts to move by
exactly the shift from the expected frame on, the samples up to 18 symbols
before the last symbol of the frame before it to be identical, and some later
sample to differ. It then generates the channel free of noise and decides the
192 symbols around each moved frame start with a matched filter at the
transmitted symbol centres, which must give exactly the transmitted points.
Decided with the frame starts of the run without the shift, 52 and 49 of those
symbols differ on channels 0 and 1 of ``timing_slip``, so a generator that
moved the frame starts without moving the samples fails. The module also adds
the reads of ``UW_MISSES`` and ``LOSSES`` and fails the generation for a
shifted channel with ``MISS_LIMIT`` below 2.

``dv.tests.handover_checks`` adds a read of ``LOSSES`` for every channel,
which must be 0, because a channel stays in LOCK through a level step and a
single missed word with ``MISS_LIMIT`` 3. It finds the transmitted frame
whose unique word moves each channel into LOCK in the model and fails the
generation of ``handover_step_frame``, ``handover_step_word`` and
``handover_dip`` when a step or dip no longer lies where the scenario states:
16 symbols or more after a word end and 96 or more before the next word for a
step in a payload, inside the word for a step in a word, and over the whole
word within 2 symbols for a dip.

Known-issue marks
-----------------

A test that fails for a known reason stays in the list with a known-issue
mark in ``dv/tests/tests.py``. ``known_issue`` gives the reason in one line,
and ``known_failures`` lists every failure of the test at its own build and
seed, exactly as the runner prints it. At that build and seed the runner runs
the test as ``--keep-going`` does, so the testbench checks every APB transfer
and runs to the end of its input, and the x-check reruns, the comparison with
the model and the isolation comparison all run after it. The runner names each
failure by its step:

.. list-table::
   :header-rows: 1

   * - Step
     - Failure as listed
   * - APB mismatch in the testbench
     - ``tb:``, the transfer and register, and the values, without the line
       of ``apb.txt`` and the cycle, for example ``tb: read ch 2 UW_MISSES:
       got 00000001, expected 00000002 under mask ffffffff``
   * - Any other testbench failure
     - ``tb:`` and the message of the assertion, watchdog, APB time-out or
       exit
   * - Comparison with the model
     - ``check:`` and each line that ``dv.model.check`` lists after its FAIL
       line, for example ``check: ch 1: session 0: first frame 9, model 13``
   * - X-check, error rate report, isolation
     - The message of the step

The test reports XFAIL only when every listed failure occurs, as often as it
is listed, and no other failure occurs. Any other failure makes it FAIL. So
does a failure that ends the run before its checks (a failed generation or
build, an assertion, the watchdog, a missing PREADY, a crash or a time-out),
even when it is listed, because the checks after it did not run. When a listed
failure no longer occurs and nothing else fails, the test reports XPASS.
``make test`` fails on FAIL and on XPASS and passes on XFAIL, so that a mark is
corrected or removed as soon as its failure changes. ``make sim`` judges a
test in the same way and exits with 0 on PASS and XFAIL. At another build or
seed the mark does not apply, and the test passes or fails like any other.

Error rate against theory
=========================

Target 2 is measured by ``make ber`` on two scenarios that together hold the
24 points of the specification (three modulations at eight ratios). Every
channel locks at 10 dB (16 dB for 8PSK) and is stepped to its point at cycle
1,300,000. The channels take slots in proportion to their ratio, so each point
collects 206,080 to 294,616 payload symbols in 31.6 million cycles.

.. list-table::
   :header-rows: 1

   * - Command
     - Points
   * - ``make ber BUILD=large SCEN=scen/ser_wide.txt``
     - BPSK, QPSK and 8PSK at 31.9, BPSK and QPSK at 15.9, every slot filled
   * - ``make ber BUILD=large SCEN=scen/ser_narrow.txt``
     - 8PSK at 15.9, BPSK, QPSK and 8PSK at 7.98, 4.0, 3.7, 3.0, 2.8 and 2.0
   * - ``make ber BUILD=large SCEN=scen/ser_sps28.txt``
     - BPSK, QPSK and 8PSK at 2.8, each on every fourth slot
   * - ``make ber BUILD=large SCEN=scen/ser_bpsk20.txt``
     - BPSK at 2.0 through four receiver settings: the defaults, a timing
       ``BLT`` of 0.002, ``LLR_SHIFT`` 0, and both
   * - ``make ber BUILD=large SCEN=scen/ser_bpsk28.txt``
     - The same at 2.8, on the BPSK waveform of ``ser_sps28``
   * - ``make ber BUILD=large SCEN=scen/ser_llr28.txt``
     - QPSK and 8PSK at 2.8, each at the default ``LLR_SHIFT`` and at 0

The report lists, per point, the symbols counted, the errors, the frames
missing, the loss of the RTL and the loss of the reference model over the same
frames. On a loaded shared machine the ``ser_wide`` and ``ser_narrow`` runs
took 107 and 116 minutes, of which 79 and 65 minutes were simulation, and
peaked at 3.1 and 5.1 GB. The ``ser_sps28`` scenario repeats the three 2.8 points
of ``ser_narrow`` in 3 million cycles, with the Es/N0 step at cycle 160,000 and
220,864 payload symbols per point. It took 27 minutes on a loaded machine, of
which 15 were simulation, and peaked at 0.8 GB. The ``ser_sps28`` run fails
at present (see the known issues).

The last three scenarios measure what the default timing ``BLT`` and
``LLR_SHIFT`` cost at the SER 1e-2 points. Their channels share one waveform
per modulation through the ``wave`` key, so that two channels differ only in
their receiver settings. Each run took 15 to 22 minutes on a loaded machine
and peaked at 1.0 to 1.3 GB, and collects 236,493 payload symbols per channel
at 2.8 and 331,072 at 2.0. The two BPSK runs fail at present, because their
channels at the default settings miss target 2.

The ``ser_short`` test of the continuous integration list counts 20,000
symbols per point, which is too few to measure a loss of 0.5 dB to a few
hundredths of a dB. It fails a point only when the errors rule out a loss of
0.5 dB, that is when ``e`` or more errors would occur in ``n`` symbols with a
probability below 0.1% at the SER of theory 0.5 dB below the point (binomial
distribution). At 20,000 symbols such a point fails from 335 errors (BPSK) or
354 and 356 errors (QPSK and 8PSK), so a loss of 0.72 dB (QPSK and 8PSK) or
0.78 dB (BPSK) is caught with a probability of one half, and a loss of 0.5 dB
fails with a probability below 0.1%. The bound assumes independent symbol
errors. Bursts, such as those of a cycle slip, widen the spread of the count,
so a point with bursts can fail at a loss below 0.5 dB.

Tracking
========

Target 4 is measured on the RTL by ``make ber`` on three scenarios,
``track_bpsk``, ``track_qpsk`` and ``track_8psk``. Each has one channel at 4.0
samples per symbol, roll-off 0.20, carrier offset 0.031, 200 ppm, Es/N0 20 dB
and both loops at BLT 0.002, on every second slot for 200,000 cycles.

The tracking probe ``dv/tb/probe/tb_track_probe.sv`` is bound into
``ipk_demod`` in every top-level testbench, so that the tests that need it run
in the same build as the others. It writes nothing unless the run is given
``+track``, which ``make ber`` and the tests marked ``track=True`` do. The
probe reads the slot buses between the units and the ``mu`` and angle inputs
of the interpolator and the derotators. It never drives a signal. The
``track_qpsk`` output with the probe is identical to the output of ``make sim
BUILD=large TEST=track_qpsk SEED=1`` without it, and the ``uw_slip_bp`` output
signature is the same with and without it.

The probe writes ``track.txt`` in the run folder, with one line for every
on-time symbol as it enters the frame sync:

.. list-table::
   :header-rows: 1

   * - Column
     - Content
   * - ``ch``
     - Channel
   * - ``session``
     - Session of the channel, counted up from 0 at each change of the epoch
       at the timing front's output and found for each symbol from its own
       epoch
   * - ``symbol``
     - Symbol number ``j`` of the matched filter output (16 bits, starting at
       -8)
   * - ``state``
     - Frame sync state of the channel when the symbol enters the frame sync
   * - ``sample``
     - Index ``n`` in the session of the decimated sample whose arrival made
       the timing front emit on-time output ``j``
   * - ``mu``
     - ``mu`` of that output in units of 2^-16 sample
   * - ``theta``
     - Carrier phase that the carrier front applied to that output, step
       included, in units of 2^-25 cycle
   * - ``joined``
     - 1 when both fronts' values carry the symbol number and session of
       the symbol

``dv/model/ber.py`` takes the sampling instant as the decimated time ``n - 2
+ mu``, converted to input beats of the channel with the filter delays
removed and the session's first beat added, exactly as the model's trace is
converted. The true carrier phase and symbol centres come from the
transmitter. The window and the error measure are those of the model's
figures: the symbols met in LOCK from two frames after the lock, and the rms
deviation of the phase error (modulo the symbol spacing) and of the timing
error (modulo one symbol) about their circular means. The RTL's window is
taken from the RTL's own frame sync state, which the probe reads some cycles
after the locking symbol entered, so it can start one symbol later than the
model's. A symbol of a measured session without ``joined`` fails the report.

Every channel whose ``ch`` line has Es/N0 20 dB and both BLT at 0.002, and
no later Es/N0 change, is judged for target 4 on the RTL's figures: the rms
phase error must be below 3 degrees and the rms timing error below 2% of a
symbol. A channel without an RTL figure fails. The target 4 table also lists
the model's figures, the RTL's mean errors, and the rms difference of the
RTL's instant and phase from the model's over the symbols of both windows.

.. list-table::
   :header-rows: 1

   * - Command
     - Model phase, timing
     - RTL phase, timing
     - RTL mean errors
     - RTL against model
   * - ``make ber BUILD=large SCEN=scen/track_bpsk.txt``
     - 2.08 degrees, 1.10%
     - 2.05 degrees, 1.10%
     - -0.009 degrees, 0.036%
     - 0.020 degrees, 0.133%
   * - ``make ber BUILD=large SCEN=scen/track_qpsk.txt``
     - 0.68 degrees, 1.10%
     - 0.62 degrees, 1.10%
     - -0.025 degrees, 0.145%
     - 0.061 degrees, 0.077%
   * - ``make ber BUILD=large SCEN=scen/track_8psk.txt``
     - 0.41 degrees, 1.16%
     - 0.41 degrees, 1.15%
     - -0.052 degrees, 0.053%
     - 0.062 degrees, 0.034%

The comparison covers the symbols that both windows hold, 22,871 for BPSK and
QPSK and 21,847 for 8PSK. The traces of these runs, read outside the make
targets, show the carrier phases of the RTL and the model drifting apart
between the start of the frequency loop and the lock, by up to 180 degrees.
The phase step posted at the lock brings them together again, so the
comparison is made over the tracking windows only.

``make ber BUILD=large SCEN=scen/mix64.txt`` prints the RTL's figures for all
64 channels, which use zero to three halfband stages, with and without the
anti-alias filter, and two of which start a second session. They are within
0.03 degrees and 0.22% of a symbol of the model's, except on channel 18 (2.0
samples per symbol, roll-off 0.05), where the model gives 0.89 degrees and
6.74% and the RTL 0.98 degrees and 5.17%. That run failed the comparison on
channel 46 (roll-off 0.05) with 18 symbol errors against a bound of 16.0,
where ``make sim BUILD=large TEST=mix64 SEED=64`` now passes with 5. The
trace of its 2 million cycles holds 601,188 lines (20 MB).

Coverage
========

``make test`` builds the unit testbenches and the small build's top-level
testbench with Verilator's line coverage, which counts every statement block
and every arm of an ``if`` or ``case`` as a point, and its user coverage, which
counts the ``cover property`` statements of the bound checkers. The large
build's top-level tests run without coverage, because its instrumented model
takes many times longer to compile. It shares every RTL line with the small
build, and the third halfband stage, which only the large build instantiates,
is covered by the ``decimator`` unit test.

``make coverage`` then merges the data of that run, without the tests that
reported XFAIL, and fails when fewer than
90% of the statement blocks or of the branch arms of ``rtl/`` are hit, or when
a cover point of the checkers is never hit. The cover points of this plan are
those ``cover property`` statements: handshake stalls and back-to-back
transfers at every port, refused transfers, forwarding at distance one and two,
a restart meeting a write-back, the mailbox and hit-note hand-overs and the
limits of the AGC gain. The lower limit of the gain (``c_gain_min``) is reached
only by ``agc_limit``. Exclusions are listed with their reasons in
``dv/coverage/exclusions.txt``. Only the simulation models of the two
register-file macros are excluded, because the macros are placed as hard
blocks.

Model checks
============

``python3 -m dv.model.stability`` computes the closed-loop poles and phase
margins of both loops at the 16-symbol delay for BLT up to 0.01.
``python3 -m dv.model.acq --trials 100`` runs the acquisition trial set of
target 3 at one input level (``--level``), runs every trial 20 frames past
the lock deadline, and counts the trials that slip or lose lock after lock. On the RTL, target 3 is run with ``python3
dv/run.py ber --build large --scen scen/acq50.txt`` and seeds 1 and 2, 50
channels each, where ``ber`` prints the RTL's lock symbol per channel. Target 3 is checked at -45, -35,
-20, -10 and -3 dBFS from seeds 1, 101 and 201. ``python3 -m dv.model.level``
sweeps the input level of one channel, and with ``--steps`` it measures the
AGC recovery after each level step of a scenario.
``python3 dv/tests/model_mid_gain.py`` runs one session of the model twice,
with the symbol gain free and held at 0, and checks that the mid output ahead
of on-time output 352 keeps the gain of block 10 while the mid output after it
takes the gain of block 11. It is not in the continuous-integration list.
``python3 dv/tests/model_handover.py`` checks the model's carrier handover on
single QPSK sessions at 20 dB: the limit table, the eight leading bits of
``D8`` and the turn count, the stages of a refined and of a direct handover
and their first released frame, a first refinement word wiped by an Es/N0
dip, 30 dB level steps inside the second refinement word, just after it
(with and without the next word wiped) and between the windows of a
720-symbol frame, quarter-cycle slips in Track one,
three and four found unique words apart, both signs of a wrong turn on
made-up histories, a carrier offset stepped by ``1 / FRAME_LEN`` in Track,
the same step after a commit of a ``FRAME_LEN`` outside the limits, and a
commit applied in Hold 2. It
takes about a minute and is not in the continuous-integration
list either. ``python3 dv/tests/model_frame_shift.py`` drops or repeats one or
two symbols of input samples of a QPSK session in Track and checks the miss,
the move of the frame timing, the withheld frame and the frames after it. It
also checks a symbol dropped at ``UW_LEN`` 16 (no move, nothing released
after a miss), a symbol dropped inside the third quarter of a found unique
word (a jump that does not count, no slip, the frame withheld, the noise
estimate kept), a unique word wiped by an Es/N0 dip (withheld, no move) and
the loss of lock instead of a move at ``MISS_LIMIT`` 1. It takes about ten
seconds and is outside the list as well.

Acquisition acceptance
======================

The carrier handover and the frame-position move for timing slips are
accepted on target 3 trial sets whose seeds were drawn after the design of
both was frozen. None of these seeds was run while either was tuned. The seed
base is taken from the freeze time HH:MM in UTC as S = (100 HH + MM) x 1000,
which gives 448000. Every seed lies above 100,000, and no earlier acquisition
run of the project used a seed above 6,000.

The reference model runs one set of 100 trials per level with ``python3 -m
dv.model.acq --trials 100 --seed S+1 --level L`` and the seeds below. On the RTL
each level is two runs of the 50 channels of ``acq50.txt``, at the first seed
of each half of the model's set, for example ``python3 dv/run.py ber --build
large --scen scen/acq50_low.txt --seed 448101``.

.. list-table::
   :header-rows: 1

   * - Level
     - Model trials from seed
     - RTL scenario
     - RTL seeds
   * - -20 dBFS
     - 448001
     - ``acq50_mid.txt``
     - 448001, 448051
   * - -45 dBFS
     - 448101
     - ``acq50_low.txt``
     - 448101, 448151
   * - -3 dBFS
     - 448201
     - ``acq50_high.txt``
     - 448201, 448251

The three scenarios run 1,700,000 cycles, so every channel, which takes one
slot in 50, receives about 8,470 symbols. That covers 20 frames of 256 symbols
after a lock at symbol 3,000. ``ber`` and the comparison do not count the
channels that slip or lose lock after lock, so ``python3 -m dv.model.acq_rtl
--dir <run folder>`` counts them from the run folder. It takes the lock symbol
and every later exit from LOCK from the frame sync state in ``track.txt``, the
slips from the slip flags of the released frames, and counts the released
frames that match no transmitted frame, as the model's trials do. A last frame
that the end of the input cuts to fewer than 32 symbols is listed apart,
because the aligner cannot match so few symbols. A slip that the carrier
handover counts while it withholds frames carries no flag, so ``SLIPS`` can be
higher than the flags show.

Netlist checks
==============

Two checks run the small build's synthesized netlist with the ASAP7
standard-cell models of the platform and the project's own models of the
register-file macros. ``make gate`` takes a two-state model of the flip-flop
cell from ``dv/gate/asap7_dff.v`` in place of the platform's. Both first run
``scripts/synth.sh small`` when the netlist is missing or older than the RTL.
They are not in the continuous-integration list, because the synthesis alone
takes about half an hour.

``make gate`` runs one top-level test with the netlist in place of the RTL.
By default this is ``restart_post`` with seed 19, the shortest test of the
small build that compares a locked channel's frames with the reference model.
It also restarts channel 0 twice and compares the channel's output with a run
of that channel alone. ``GATE_TEST`` and ``GATE_SEED`` name another test of the
small build. The test passes on the same comparison as in ``make sim``. The
bound checkers are left out, because they look at RTL signals that the netlist
does not keep. Verilator runs the netlist with two-state values from random
initial state, so this test does not look for unknown values.

Yosys first replaces every cell instance with the gates of its model and keeps
the units as modules (``build/gate/netlist_flat.v``). Verilator's inlining of
the cell instances themselves takes a time that grows faster than their number
(2 s for the demapper's 20,416 cells and 42 s for the frame sync's 66,759), and
a build with the whole netlist did not finish in 53 minutes. The timing blocks
and primitive tables of the platform's models are removed before Yosys reads
them, because it cannot parse them, and Yosys fails if any cell is left in the
flattened netlist.

``make xreset`` runs the netlist in Icarus Verilog from unknown state, every
flip-flop and RAM bit X at time 0. It holds ``rst_n`` low with idle inputs for
the 16 cycles of the specification and fails on any X on ``m_axis_tvalid``,
``s_apb_pready``, ``s_apb_pslverr`` or ``irq`` in the last reset cycle or in
any of the 83 cycles after it, naming the signal and the cycle. It also fails
on any X in a flip-flop of control state in the first cycle after reset and in
the last cycle of the run. Nine register reads start in the first cycle after
reset. ``ID``, ``IRQ_STATUS``, ``IRQ_ENABLE``, the three port counters,
``IRQ_CHANNELS0`` and channel 0's ``CTRL`` must return their reset values, and
a read of the unmapped address 0x0100 must end with ``PSLVERR``.

``dv/gate/control_state.txt`` maps the specification's control state to
netlist names as glob patterns, since synthesis names a flip-flop after the
unit port that it drives where there is one. Flip-flops that synthesis left
without a name are checked as control state. The check fails on a line of the
list that is not one pattern, on a pattern that matches no flip-flop, on a
sequential cell other than a flip-flop, on a flip-flop of the netlist text that
the script did not read, and on a missing netlist. A copy of the netlist in
which ``irq_reg`` takes its own value in place of its reset logic, made by hand
outside the make targets, failed the check on ``irq`` in each of the 83 cycles
after reset and on that flip-flop.

Drop counts
===========

With ``--drop-counts`` the generator reads ``DROP_FRAMES`` and ``DROP_SYMBOLS``
of every channel after the output has drained, and the testbench logs every
APB read to ``apb_reads.txt``. The checker counts, from the RTL's first frame
on, every model frame that the output lacks in part or in whole, and the symbols
missing from it. Both counters must equal these totals.

A frame that a restart ends is counted as a range. Its FIFO contents are
flushed and counted, but the symbols still in the pipeline are neither output
nor counted. The comparison with the model therefore accepts such a frame
short or missing. The checker takes the longest delay from the model's release
cycle to the port, over symbols that left away from every stall, as the bound
of that pipeline delay. The frame adds one to ``DROP_FRAMES`` when more of its
symbols reached the stalled output before the restart than the FIFO and the
port hold, and zero or one otherwise.

Checks on the checks
====================

``fifo_overflow`` runs the check with ``--self-test``. After a pass, the checker
applies seven faults to channel 0's output one at a time (a symbol missing
inside a whole frame, a drop of 20 symbols that resumes before the next frame
start, a lost frame start flag, a frame missing its first 8 symbols, a frame
delivered twice, and each drop counter off by one) and fails unless the check
rejects every one.

``uw_slip_bp`` applies the same seven faults to every channel, and also removes
the last 40 symbols of a frame that the prediction holds whole, with both drop
counters raised to match, which the cut rule must reject. ``sps_change`` flips
the sign of the first LLR of every eighth symbol in the parted frames, few
enough that each frame still aligns with its transmitted frame. The rule for
parted loops must reject this copy by bit agreement or by the error bound.
With ``--parted-acquisition`` the same flips are applied to the frames that
only one side released, in the RTL's output or in the model's, and the rule
for one-sided frames must reject the copy. On a copy of the ``mix64`` run at
seed 64 without channel 5's first frame, made outside the make targets, the
model-only frame passed and its flipped copy was rejected.

The checks added for ``status_run`` were each run once on a copy of the seed 6
or seed 5 run with a deliberately wrong expectation, outside the make targets,
and each copy failed: ``RESTART_BUSY`` expected at 0 in the read 255 cycles
after the enable and at 1 in the read 256 cycles after the restart (one
mismatch each), ``FREQ`` expected around the negated integrator (22 of 22
fail), and the output with the first two frames of the second session
removed (the first-frame rule fails) or one frame inside it removed (the
missing-frame and delivery checks fail).

The ``NOISE`` check was run with ``python3 -m dv.model.check`` on copies of
passing runs with a planted fault, outside the make targets, and each copy
failed. One read of ``noise_high`` (seed 1) and one of ``status_sps2`` (seed
2) were expected 3 units higher, every read of ``status_run`` (seed 6) was
expected from ``1.1 s`` (21 of 22 fail), and one read was removed from
``apb_reads.txt``. On copies of the ``status_sps2`` run, the four reads out of
bound fail as not judged without ``track.txt`` and, for the word whose
symbols 1000 to 1010 were removed from ``track.txt``, without them. With
``mu`` raised by 0.3 of a sample in ``track.txt`` over the 64 symbols of the
word ending at symbol 1047, its read was printed as exempt at 0.131 of a
symbol and the other three still failed.

The known-issue marks of ``handover_step_frame`` and ``handover_step_word``
were each tried on copies of their seed 30 runs with a fault planted in the
expected reads of ``apb.txt`` or in the output ``out.txt`` handed to the check,
outside the make targets. A second wrong read (``UW_MISSES`` of channel 0
expected at 1) and the LLR signs of 224 output symbols of one channel negated
(channel 3 and channel 2) each made the test FAIL next to its listed failures.
A watchdog budget of 60,000 cycles made ``handover_step_frame`` FAIL before
its checks. The listed read expected at the value that the RTL returns made
each test report XPASS, and the listed read of ``handover_step_frame``
expected at 4 made it FAIL.

``python3 scripts/bypass.py run`` removes one unit's function or opens one loop
in a copy of the RTL and runs ``qpsk_sps4`` and ``qpsk_sps37`` on it. Each
bypass must make at least one of them fail. Over the specified input range
the symbol gain alone brings the outputs to ``A_ref``, so the AGC bypass can
only be caught by the ``AGC_GAIN`` reads of ``level_low`` and ``level_high``.
The AGC bypass applied to a copy of the present RTL makes both fail on those
reads and leaves ``qpsk_sps4`` passing. The two tests have not joined
``scripts/bypass.py`` yet. ``python3 scripts/mutants.py run``
does the same for the one-line faults of ``dv/mutants/mutants.tsv`` against
the unit tests, and ``make mutants`` runs it.

Corner cases still to be written
================================

The requirements name these cases. They are planned as directed tests and are
not written yet:

* a reset while a mailbox entry of the channel is pending;
* a restart in the exact cycle of a frame sync post, which cannot be placed
  from the ports because the post's cycle is not specified;
* a held commit whose unique word is missed in LOCK, so that the channel
  returns to SEARCH before the apply symbol (the frame sync unit test covers
  the VERIFY case only);
* a search hit in the four symbols before the apply symbol of a commit that
  changes ``FRAME_LEN``.
