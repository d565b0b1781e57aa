Equalizer verification
======================

Testbench
---------

``tic_eq_top`` is simulated with Verilator under a C++ harness of its own
(``dv/eq/tb``), built like the engine's. The harness drives the stream and the
APB port cycle by cycle and runs the tests registered with ``EQ_TEST``. Each
test gets a fresh context and model and its own seed, derived from the run
seed and the test name, and every register starts from a random value
(``+verilator+rand+reset+2``, ``--x-assign unique``, ``--x-initial unique``).
The RTL is built with ``--assert`` and ``-Wall``, so a failing SVA assertion
fails the test in which it fires.

In every cycle the harness checks the port rules of the interface
specification. While ``i_rst_n`` is low, ``o_valid``, ``o_pready`` and
``o_irq`` must be low. After the first reset ``o_ovr`` must be zero on a word
with ``o_valid`` low. The APB master counts the wait cycles of every transfer
(none for a write, one for a read), holds every pin through the wait cycles,
draws ``i_pprot`` and the ``i_pwdata`` and ``i_pstrb`` of a read at random, and
can insert a random number of idle cycles before each transfer. With no idle
cycle the setup of the next transfer follows the access of the last one with
``i_psel`` held high.

Models
------

Expected values come from models written from the interface and datapath
specifications, never from the RTL.

.. list-table::
   :header-rows: 1

   * - Model
     - Source
     - Use
   * - cycle model
     - ``dv/eq/model/tic_eq_model.cpp``
     - bit-exact correction, modes, the swap and its timing, the register
       file, the sticky bits and ``o_irq``; the scoreboard compares
       ``o_valid``, ``o_ovr``, ``o_data``, ``o_pready``, ``o_pslverr``,
       ``o_prdata`` and ``o_irq`` with it in every cycle
   * - double-precision model
     - ``EqArith::correct_double`` in the same file
     - ``x - sum c_p 2^-20 (h_p * x)`` with the integer taps of
       ``tic_eq_basis_coef.h`` and no rounding, for the 1 LSB bound
   * - solve model
     - ``dv/eq/model/tic_eq_solve_model.cpp``
     - ``eq_solve``, the bit-exact normalisation, factorisation, solution,
       inverse mode DFT and update of the solve specification as one
       function, from the epoch sums and the committed state to the shadow
       set, the held modes, the clamp flags and the convergence state; it is
       not yet compared with ``tic_eq_solve``, which is not wired at the top
   * - register table
     - ``dv/eq/tests/reg_table.py``
     - restates the register and clamp tables of the interface specification
       as a C++ header at build time

Every test also makes checks of its own that need no model, such as the
shifted input of a bypassed word, the word in which a set changes and the
cycle in which ``o_irq`` rises. Each test counts what it exercised (words
compared, errors answered, swaps) and fails below its goal, so it cannot pass
without reaching its feature.

Builds
------

``make -C dv/eq run CFG=default|small|large`` builds and runs one of the three
builds. The RTL is verilated into a library of its own, so a change of the
testbench recompiles only the testbench. ``BUILD_DIR`` moves the build, ``JOBS``
(3) limits the compile jobs, ``SEED`` (1) sets the run seed, ``TEST`` runs a
comma-separated list of tests and ``SHARDS`` splits the tests over processes.
Each test prints one PASS or FAIL line, and the run closes with
``N passed, N failed``. A process that stops without that line, on a crash or
a ``$finish``, is counted as a failure.

.. list-table::
   :header-rows: 1

   * - Build
     - ``NUM_CH``
     - ``IN_W``
     - ``EQ_SHAPES``
     - ``BASIS_TAPS``
   * - default
     - 8
     - 16
     - 3
     - 15
   * - small
     - 4
     - 10
     - 2
     - 7
   * - large
     - 16
     - 16
     - 3
     - 23

Every test runs at every build. ``scripts/test.sh`` runs them as the suites
``eq-default``, ``eq-small`` and ``eq-large``.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
     - Cover points
   * - ``latency_modes``
     - ``o_valid`` and ``o_ovr`` of cycle ``t`` equal the input of ``t - 10``
       through bypass, frozen and tracking with 40% invalid words, every
       sample of a bypassed word is its shifted input ten cycles later, and
       corrected words are bit-exact with the model
     - 500 valid words, 100 bypassed words, 300 corrected words, corrected
       words in each of frozen and tracking
   * - ``latency_single_words``
     - isolated words with an impulse in one lane leave exactly ten cycles
       later, with the impulse in its own lane, in every mode
     - 20 words per mode
   * - ``bypass_exact``
     - ``o_data`` equals ``i_data * 2^(16 - IN_W)`` with a full-range set
       active and both input extremes frequent, no STICKY_OSAT bit, ACT and
       SWAP_COUNT after an apply in bypass
     - 2,000 words
   * - ``exact_random_sets``
     - bit-exact output with 12 sets applied over APB while full-scale random
       words flow, every order and channel, values up to each clamp, and the
       word of the change: for an APPLY write that completes in cycle ``t``
       the words of ``t - 6 .. t - 4`` are corrected by the old set and those
       of ``t - 3 .. t`` by the new one, computed with both sets; ACT and
       SWAP_COUNT after each apply
     - half of the applies change a word in ``t - 4 .. t - 3``, 100 corrected
       words per apply
   * - ``exact_tones_noise``
     - as above with three tones and noise and 30% invalid words
     - as above, 10 applies
   * - ``exact_extremes``
     - input at the rails only, in random signs and in periodic patterns that
       follow the signs of each basis filter's taps (so that its output
       reaches its bound), sets with every coefficient at plus or minus its
       clamp, bit-exact with the model
     - 100 saturated words, 2,000 corrected words
   * - ``exact_single_coefficients``
     - one coefficient at a time at its clamp, for every order and channel,
       and its ACT readback
     - 20 corrected words per coefficient
   * - ``double_model``
     - within 1 LSB of the double-precision correction, tones and random
       input at 70% of full scale, sets within half of each clamp
     - no saturated word, 7,000 words compared
   * - ``saturation``
     - raised gain on a random subset of channels saturates at both rails,
       STICKY_OSAT holds exactly that subset, IRQ_STATUS and ``o_irq`` follow
       IRQ_EN, a clear under continued saturation leaves the bits set, and a
       clear after the saturation stops sticks; nothing saturates in bypass
     - 10 samples at each rail, 20 saturated words
   * - ``sticky_overrange``
     - an overrange flag of a valid word sets its channel's bit from two
       cycles after the word (a read whose first access is one cycle after
       still sees zero), invalid words set nothing, ``o_irq`` follows, W1C
       clears, and an event on a sticky bit that is already set sets
       IRQ_STATUS again
     - every channel, both read times
   * - ``sticky_timing``
     - ``o_irq`` rises exactly two cycles after an overrange word and eleven
       cycles after a saturated word, and STICKY_OVR and STICKY_OSAT read zero
       one cycle before
     - four words of each kind
   * - ``regs_identity``
     - ID, VERSION and every CONFIG field against the build
     -
   * - ``regs_reset_values``
     - every mapped register at its reset value after a reset from random
       state
     - every mapped address
   * - ``regs_read_write``
     - write and read back every FG, CTRL and IRQ_EN with bits set outside
       the fields, FG reaches ACT only through an apply, sign extension of
       ACT
     - three rounds of every register
   * - ``regs_illegal``
     - MODE 3, FG beyond each clamp, writes to every read-only register and
       reads and writes of reserved, out-of-range and unaligned addresses
       answer PSLVERR, error reads return zero, and no register changes
     - 150 error responses
   * - ``regs_strobes``
     - byte strobes merge into FG and the merged value decides legality,
       CTRL, IRQ_EN and APPLY without byte 0 change nothing, W1C acts only on
       strobed bytes
     - 20 refused and 50 partial writes
   * - ``regs_apply_w1s``
     - APPLY of 0 does nothing, every APPLY of 1 swaps even with the same
       set, APPLY and APPLY_PENDING read zero after the swap
     - six applies
   * - ``freeze_boundary``
     - a CTRL write that completes in cycle ``t`` changes the mode from the
       word of ``t + 1``: the words of ``t - 1`` and ``t`` keep the old mode
       and those of ``t + 1`` and ``t + 2`` take the new one, checked against
       the shifted input; STATUS.MODE
     - 24 changes into and out of bypass
   * - ``tracking_holds``
     - tracking holds the active set with no swap and no discarded commit
       over 40,000 cycles of noise, since this release has no loop
     - 30,000 corrected words
   * - ``override_readback``
     - each applied set reads back whole through ACT between two equal
       SWAP_COUNT reads, FG unchanged by the apply, SWAP_COUNT wraps at 16
       bits after 65,537 back-to-back applies
     - five sets, the wrap
   * - ``event_w1c_meets_event``
     - a W1C write of STICKY_OVR, STICKY_OSAT or IRQ_STATUS at the edge at
       which a new event sets the same bit leaves it set, and a write one
       cycle after the event clears it
     - every channel, all three registers, both orders
   * - ``event_irq_en_meets_event``
     - an IRQ_EN write and a new event in one cycle raise ``o_irq`` from the
       next cycle
     - eight rounds
   * - ``event_apply_and_writes``
     - an apply in bypass swaps and its set corrects the first word after
       bypass; a CTRL or FG write directly behind an APPLY write (the nearest
       a single master comes to the pending cycle) leaves the swap as it was
     - six rounds
   * - ``apb_random_traffic``
     - 3,000 random reads and writes of mapped and unmapped addresses with
       random strobes and idle cycles under traffic, every response against
       the model
     - 4,000 access cycles, five swaps
   * - ``random_soak``
     - 200,000 cycles of random actions: FG writes (some illegal, some with
       partial strobes), applies, CTRL writes including MODE 3, IRQ_EN, W1C
       writes, reads of mapped and random addresses, resets of one to five
       cycles and changes of the stream among random, tones, noise and rail
       samples with random gaps, every port compared with the model in every
       cycle
     - 30,000 corrected and 10,000 bypassed words, 100 swaps, six resets, 100
       saturated words
   * - ``reset_under_traffic``
     - resets of 1 to 20 cycles under traffic with saturation, overrange and
       ``o_irq`` high, some with a write in its access phase cut off, some
       with that access phase held on after reset (it must end in the first
       cycle with PSLVERR): no word in flight leaves valid, every register,
       FG and ACT at reset
     - ``o_irq`` high at five of the eight resets, 2,000 words compared
   * - ``reset_first_cycle``
     - a word and an APB write or read whose setup is in the first cycle
       after reset are accepted: the write completes in the second cycle, the
       read in the third, the word leaves ten cycles later
     - six resets of one to three cycles
   * - ``reset_pending_apply``
     - a reset in the cycle in which an apply is pending discards it and
       clears the banks
     - four rounds
   * - ``reset_held_write``
     - a CTRL write whose access phase is cut by reset and held by the master
       after it: ``o_pready`` low in reset, then PSLVERR and zero
       ``o_prdata`` in the first cycle after, CTRL still at reset, and the
       next read and write of CTRL complete normally
     - resets of one, two and three cycles
   * - ``reset_held_setup``
     - as ``reset_held_write`` with reset in the setup cycle only, for a CTRL
       write and a read of ID
     - two rounds of each
   * - ``reset_held_read``
     - a read of ID with reset from its second access cycle, held after it:
       PSLVERR and zero ``o_prdata`` in the first cycle after, and the next
       read of ID and write of CTRL complete normally
     - resets of one, two and three cycles
   * - ``solve_model_double``
     - a check of the solve model alone: channel errors are drawn for every
       order, their mode DFTs are the true estimates, the sums are built from
       random basis responses and weights, and one full cold step from a zero
       state must give the negated errors less their mean within 2^-18 of a
       coefficient; empty sums hold every mode and make no commit
     - 20 runs that commit
   * - ``regs_header``
     - every address, access type and reset value of the specification's
       register table (parsed from the document at build time) against
       ``include/tic_eq_regs.h`` and the model, both ways, every named field
       against its header macro, the clamps against the coefficient table
     - every register of the table

Unreachable events
------------------

Of the events-that-meet table of the interface specification, the rows with a
loop commit cannot occur at the top in this release, because no loop is
wired. An FG or CTRL write cannot complete in the cycle in which an apply is
pending, because the apply is pending only in the cycle after its APPLY write
completes and the next transfer needs that cycle for its setup. The nearest
sequences are run by ``event_apply_and_writes``.

Results
-------

``make -C dv/eq run`` with the default seed (1) and three shards gives the
results below. The worst errors are those of ``double_model``, whose bound is
1 LSB, and of ``solve_model_double``, in units of ``2^-30``. The tests other
than ``reset_held_write``, ``reset_held_setup`` and ``reset_held_read`` also
passed with run seeds 2 to 11 at every build, and those three were run with
seed 1 only.

.. list-table::
   :header-rows: 1

   * - Build
     - Passed
     - Failed
     - Worst error against the double model
     - Worst solve model error
   * - default
     - 33
     - 0
     - 0.506 LSB
     - 229
   * - small
     - 33
     - 0
     - 0.506 LSB
     - 21
   * - large
     - 33
     - 0
     - 0.506 LSB
     - 292

Not yet verified at the top: the estimator, the qualifier and the loop, which
this release does not contain, and so the commit rows of the events table,
STATUS.DISCARDED and the integration of ``tic_eq_solve``.

Coverage and planted faults
---------------------------

``make coverage`` builds ``tic_eq_top`` at its three CI builds with line,
branch and user coverage, runs these tests, runs the benches of
``tic_eq_coef`` and ``tic_eq_solve`` with coverage as well (the top ties the
loop side of the bank off and does not yet place the solve), and merges the
data with the engine's. The cover points are the ``cp_eq_`` properties of
``dv/eq/cover``, bound into the design:

.. list-table::
   :header-rows: 1

   * - Group
     - Cover points
   * - stream
     - a word in each mode, a word entering and leaving bypass, a bypass or
       set change between two words, a word in the first cycle after reset,
       a word in flight when reset falls, overrange on a valid and on an
       invalid word, on every channel
   * - swap
     - an apply in each mode, an apply write without byte 0, a wrap of the
       swap counter, a commit taken, a commit refused for its tag, its mode or
       a pending apply, a commit in the cycle of an apply write, tracking left
   * - output
     - saturation at both rails on every channel, STICKY_OSAT of every channel
   * - APB
     - a read, a write, back-to-back transfers, partial strobes, each cause
       of PSLVERR, a setup in the first cycle after reset, a transfer cut by
       reset, an access held through reset, a W1C write meeting an event,
       an IRQ_EN write meeting an event, the interrupt rising, reset with the
       interrupt high and with an apply pending
   * - solve (its bench)
     - a commit, a run with no commit, a held mode, a disabled order, a
       clamp, CONVERGED, a cold restart

The equalizer's rows of ``dv/mutants/mutants.tsv`` (deliberate test bugs,
applied to copies by ``make mutants``) were drawn by the script across
``tic_eq_in``, ``tic_eq_basis``, ``tic_eq_basis_fir``, ``tic_eq_apply``,
``tic_eq_coef``, ``tic_eq_regs`` and ``tic_eq_solve``, seven in control logic
and eight in data, each with the test that catches it.
