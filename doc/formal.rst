Proofs and coverage
===================

Two checks complement the simulation tests. ``make formal`` proves, at small sizes, the ordering and
ownership rules that simulation misses most easily. ``make coverage`` measures the line and branch coverage
of the RTL that the whole regression reaches.

Proofs
------

``make formal`` runs every task of every SymbiYosys file under ``formal/`` and prints, for each task, its
outcome, its mode and its depth. A task passes only when SymbiYosys reports PASS. A failed property, an
undecided result, an error or a time-out (``TIMEOUT``, 1,800 seconds a task by default) fails the target.
Each task keeps its work folder and log under ``build/formal/``.

Aligner proof
~~~~~~~~~~~~~

The proof in ``formal/aligner/`` checks that the aligner conserves the order of sector frames. The harness
``fsy_aligner_props`` drives the aligner from abstract lane receivers. Each receiver runs the control logic of
the lane receiver, that is its three states, the allocation of its three buffers at the first hit beat, the
judgement of a header two cycles after it and its events, but every beat is a free choice: a good header, a
hit beat, a trailer with a free CRC outcome, or any other beat. A time-out may end any cycle without a beat on
a locked lane. A completed frame may therefore be as short as a header, one hit beat and a trailer, and
completions may come in any cycle that the receiver's own rules allow. A trailer or a time-out in the two
cycles after a header that is being judged counts as a hit beat or an idle cycle, as in the receiver, and so
does a trailer before the frame's first hit beat, since every lane frame has hit beats. Frame numbers,
sequence and cadence flags, the start value of the cycle counter and the register inputs are free.

The properties sit in ``fsy_aligner_checks``, which a ``bind`` statement attaches to every instance of
``fsy_aligner``. They watch the aligner at its ports: a completion event hands a buffer to the aligner and a
``buffer_free_o`` pulse hands it back. The window's close, release and discard strobes and the held
completions are read inside the aligner. A window that closes while the previous frame is still in flight
keeps its completions in the held queues until that frame has left, and hands them over to the decision
then.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - What it states
   * - ``StartWithNoneInFlight``
     - A closed window hands its completions to the decision only when no earlier window waits for its
       release or discard, so frames leave in the order their windows closed.
   * - ``FireOnlyInFlight``, ``ReleaseOrDiscard``
     - Every release or discard ends exactly one closed window, so each window releases at most once.
   * - ``ReleaseIsWindow``
     - The release strobe at the port follows the release of the window in flight.
   * - ``WindowHandsBack``
     - The cycle after a release or discard, every lane that the window took gets back the buffer of the
       completion the window took, and besides it at most the buffer of a completion that arrived late in the
       cycle before.
   * - ``ReleaseAnchorTaken``
     - The anchor of a released frame is the completion cycle of one of the completions its own window took.
   * - ``TakeOldest``
     - At the hand-over a window takes the oldest completion that each of its lanes has handed over and not
       got back.
   * - ``FreeOnlyCompleted``
     - A buffer is handed back only while it holds a completion, so no completion is taken twice.
   * - ``DoneOnFreeBuffer``
     - A completion never arrives on a buffer that still holds one.
   * - ``HeldOnce``
     - Every completion handed over and not yet handed back is in exactly one place: the head or the tail of
       its lane's held completions, the window in flight, or the buffer pulse of this cycle (a late
       completion is handed back the cycle after it arrives). None is lost.
   * - ``ReleaseSpacing``
     - Two releases are at least 24 cycles apart.
   * - ``WindowClosesInTime``
     - A window closes at most 8 cycles after the cycle it opens in.
   * - ``HandoverInTime``
     - A window is handed over to the decision at most 23 cycles after the cycle it opens in, also when it
       was queued behind the previous frame.
   * - ``OverrunExact``
     - Every good header starts a frame, and a started frame is dropped as an overrun exactly when the
       aligner held two completions of its lane at its header.
   * - ``UnplacedFrameRefused``
     - A frame whose first hit beat finds all three buffers in use is refused by its judgement no later than
       the cycle after that beat, so a frame that the judgement accepts always finds a free buffer for its first
       hit beat, even when its header found none. This property sits in the harness's receivers, and
       ``fsy_lane_rx`` asserts the same rule.

The proof runs at a size of three active lanes. Lanes 3 to 5 receive no beat and stay in HUNT, so they are
never locked and never hold a completion. All other sizes are those of the design. The ``prove`` task
leaves the start value of the cycle counter free. The ``anchor`` and ``cover`` tasks start it at 0xFFF0,
which keeps their solvers fast, so the completion stamps wrap through zero inside every trace.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Depth
     - Result
   * - ``prove``
     - PDR (``abc pdr``)
     - Unbounded
     - Every property except ``ReleaseAnchorTaken`` is proved for all reachable states
   * - ``anchor``
     - Bounded model check (``abc bmc3``)
     - 40 cycles from reset
     - ``ReleaseAnchorTaken`` holds in every trace of 40 cycles
   * - ``cover``
     - ``smtbmc yices``
     - 24 cycles
     - A release, a discard, a SKEWED, a MISALIGNED and a LATE code on each active lane are reached, so the
       properties are not vacuous

All three tasks pass. On 8 cores each took between 20 seconds and 6 minutes, depending on the other jobs
running, with ``anchor`` the longest.

``ReleaseAnchorTaken`` compares 16-bit completion stamps across the decision pipeline and does not converge
under PDR, so only the bounded check covers it. The first release is reachable at cycle 10 and a second
one at cycle 34, so a depth of 40 checks the anchor of up to two releases.

The proof leaves out the following, which the simulation tests cover:

* the hit data. The lane writes are not driven and the raw frame is not read, so the lane buffers and the
  raw frame register drop out of the proof;
* the lane framing, the CRC, the 24 hit beats and the time-out counter of the real receiver, which the
  abstract receiver replaces by free choices that include every sequence the real one can make;
* the frame number vote, the lane codes and the gap fields of the frame information, apart from the anchor;
* the register snapshot and the bank inputs;
* lanes 3 to 5, and reset after the start.

Simulation
~~~~~~~~~~

The same properties run as concurrent assertions in every simulation. The test runner adds each
``formal/<unit>/*_checks.sv`` file to every run, and its ``bind`` statement attaches the checks to the unit
wherever the unit is instantiated. In simulation ``WindowClosesInTime`` is written as
``open |-> ##[0:8] close``, and the release spacing is the aligner's own ``ReleaseSpacing`` assertion. The
proof reads the RTL with ``SYNTHESIS`` and ``FSY_PROOF`` defined, which turns off the RTL's own concurrent
assertions, because the proof tool does not read implications. The checks then take their one-expression
form.

Output FIFO proof
~~~~~~~~~~~~~~~~~

``formal/fsy_out_fifo.sby`` proves the output FIFO with a harness of its own, at a reduced number of frame
packets. ``make formal`` runs it with the aligner proof and prints its outcome and depth the same way.

Share receive port proof
~~~~~~~~~~~~~~~~~~~~~~~~

The proof in ``formal/share_rx/`` checks the receive rule of a share receive port (``fsy_share_rx``, lower
port). The harness ``fsy_share_rx_props`` drives the port with free beats. A beat that follows two valid
beats can instead carry the right CRC of those two beats and its own low half, so good packets are as easy
to reach as bad ones. Deadline strobes, their frame control and the register snapshot are free, and a
deadline may come in any cycle, also in consecutive cycles, which covers the spacing of at least 24 cycles
that the design guarantees. Frame numbers of headers and deadlines are kept below 4, so numbers repeat and
packets meet buffers, deadlines and past deadlines with the same number.

The properties sit in ``fsy_share_rx_checks``, which a ``bind`` statement attaches to every receive port.
They keep their own count of the deadlines each stored packet has been present at.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - What it states
   * - ``HaloCarriesFrame``
     - When a frame's halo takes a packet, the packet's number is the frame's number.
   * - ``HeldPastTwoDeadlines``
     - No buffer holds a packet after the second deadline at which it was present. A packet placed in a
       deadline's own cycle counts as present at that deadline.
   * - ``StoredPacketUsed``
     - When a buffer holds the packet of a frame at that frame's deadline, the deadline uses a packet. It is
       that one unless a packet with the same number arrives in the deadline's cycle, which is used instead.
       An arrival into full buffers in that cycle cannot evict it.
   * - ``KeptBesideUsedArrival``, ``NotOverwrittenBesideUsedArrival``
     - When a deadline uses an arriving packet at once, a stored packet of another frame that has not yet
       been present at a deadline is neither overwritten nor freed.
   * - ``SeenMatchesAge``
     - The port's own mark of a packet that was present at a deadline agrees with the proof's count. PDR
       needs this invariant to prove the two properties above.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Depth
     - Result
   * - ``prove``
     - PDR (``abc pdr``)
     - Unbounded
     - Every property holds for all reachable states
   * - ``bmc``
     - ``smtbmc yices``
     - 32 cycles from reset
     - Every property holds in every trace of 32 cycles
   * - ``cover``
     - ``smtbmc yices``
     - 16 cycles
     - A complete, a degraded, a bad and a missing halo, a late and a replaced packet, a stored packet at
       its second deadline in each buffer, an arrival into full buffers in the cycle of a deadline that uses
       a stored packet, and an arrival used at once beside a stored packet in each buffer are reached, so
       the properties are not vacuous

The bounded task repeats the unbounded one with a second engine. A packet's three beats and its judgement
take five cycles, so 32 cycles hold several packets and deadlines. All three tasks pass. On 8 cores,
with the other proofs of ``make formal`` running beside them, ``prove`` took 38 seconds, ``cover`` 61 and
``bmc`` 231. Alone, ``bmc`` took 66 seconds. With the properties of the deadline's cycle added, run
one after another with simulations beside them, ``prove`` took 8 seconds, ``cover`` 28 and ``bmc`` 69. Two planted
faults, a buffer that never ages and a swapped buffer select at the deadline, made ``bmc`` fail
``HeldPastTwoDeadlines`` and ``HaloCarriesFrame``. A port that places an arrival before the deadline of its
cycle made ``bmc`` fail ``NotOverwrittenBesideUsedArrival`` at step 12, and ``StoredPacketUsed`` at step 13
when the properties beside a used arrival were left out. As with the aligner, the same properties run as
concurrent assertions in every simulation.

The proof leaves out the band contents, which no property reads, the upper port, which differs only in the
edge it expects, and reset after the start. The simulation tests check the halo contents and the counter
events against the model.

Hit window proof
~~~~~~~~~~~~~~~~

The proof in ``formal/hit_window/`` checks the union rule of the two-frame hit window (``fsy_hit_window``).
The harness ``fsy_hit_window_props`` gives the unit planes of 2 wires (``PLANE_WIRES`` = 2), which is
enough because every wire of the union is formed alike. Releases, discards, resets, frame numbers over
all 32 bits, lane codes, register snapshots and hits are free, and releases may come in any cycle. The only
assumption is that a release and a discard never come in the same cycle, which the aligner guarantees and
the unit asserts.

The properties sit in ``fsy_hit_window_checks``, which a ``bind`` statement attaches to the unit. They watch
the unit at its ports only. The checks keep their own copy of the previous release (its planes, number and
lane codes, and whether a reset or a discard came since) and predict every output from it.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - What it states
   * - ``StartOneAfterRelease``
     - ``start_o`` is high exactly in the cycle after each release.
   * - ``UnionRule``
     - ``ctl_o`` is the release's control, with ``union_formed`` set exactly when ``TWO_FRAME_EN`` is set
       in the frame's snapshot, a frame was released before with no reset or discard since, and the
       frame's number minus that frame's number is 1 modulo 2^32.
   * - ``NoUnionAtFirstRelease``
     - The first release after a reset never forms a union.
   * - ``UnionIsOr``
     - ``raw_o`` is the OR of the two frames' planes with a union and the frame's own planes without one.
   * - ``LaneOkOfBoth``
     - Bit s of ``lane_ok_o`` is set when lane s is OK in the frame and, with a union, also in the
       previous frame.
   * - ``UnionEvents``
     - ``union_o`` and ``miss_o`` pulse with ``start_o``, for a union and for two-frame mode without one.

In the proof the predicted outputs hold from one release to the next, so each property states the outputs
in every cycle and also covers holding them until the next ``start_o``. In simulation the properties are
checked at ``start_o``, and ``HeldUntilNextStart`` checks that the outputs do not change between starts.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Depth
     - Result
   * - ``prove``
     - PDR (``abc pdr``)
     - Unbounded
     - Every property holds for all reachable states
   * - ``cover``
     - ``smtbmc yices``
     - 12 cycles
     - A union, a union across the wrap of the frame number, a union with a lane not OK, a miss at the
       first release and a miss after a reset are reached, so the properties are not vacuous

Both tasks pass. ``prove`` took 24 seconds and ``cover`` 6 seconds on one core. Three planted faults, a
discard that leaves the kept frame valid, lane-OK bits that ignore the kept frame and a kept number of F + 2,
each made ``prove`` fail.

The proof leaves out the other wires of each layer, which are formed alike, and the unit's effect on the
rest of the pipeline, which the simulation tests cover.

Cluster receiver proof
~~~~~~~~~~~~~~~~~~~~~~

The proof in ``formal/calo_rx/`` checks the buffer rules of the cluster receiver (``fsy_calo_rx``): the
late rule, the five arrival rules, the freeing of the four buffers and the copy and cause at each cluster
deadline. The harness ``fsy_calo_rx_props`` cuts the receiver at its judged frame. The proof script deletes
the registers that hold a good arrival, its frame number, its clusters and a bad decision (``arrive_q``,
``arrive_frame_q``, ``staging_q`` and ``bad_q``) and drives those nets from free inputs of the harness. Good
arrivals and bad decisions can therefore come in any cycle, alone or together, with any clusters, which
includes every sequence that the lane receiver can make. The lane input is idle, so the framing, the CRC
and the time-out of the receiver drop out of the proof.

Deadline strobes are free, with at least ``RELEASE_FLOOR`` (24) cycles between two of them, as the send unit
guarantees. Their frame control and the release inputs are free too. Frame numbers of arrivals and
deadlines are kept below 8. The buffers compare numbers for equality only, and at most eight numbers are in
play at once (four buffers, two past deadlines, the arrival and the deadline), so 8 values reach every case
that 32-bit numbers reach, a restart or a repeated number included.

The properties sit in ``fsy_calo_rx_checks``, which a ``bind`` statement attaches to every instance of the
receiver. The checks keep their own model of the four buffers (which hold a frame, its number and clusters,
the deadlines it has been present at and the order of arrival), of the last two deadlines and of the bad
decisions since the previous release, kept for each slot at its release. They take only the choice among free buffers from the receiver, and
predict every copy and cause and the late and replaced events from the model. An arrival and a deadline
that the receiver sees in one cycle count as one cycle of the rules.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - What it states
   * - ``LateExact``
     - ``late_o`` pulses in the cycle after a good arrival exactly when its number equals the number of
       one of the last two deadlines before the arrival's cycle. A deadline in the arrival's own cycle does
       not count.
   * - ``StoredByRule``
     - A good arrival that is neither late nor used at once by a deadline of its cycle is written to one
       buffer: the buffer holding its number (rule 3), else a free buffer (rule 4), else the buffer of the
       frame that the same cycle's deadline uses, else the buffer of the earliest arrival (rule 5). No
       other arrival writes a buffer.
   * - ``ReplacedExact``
     - ``replaced_o`` pulses in the cycle after an arrival exactly when rule 3 applies, or rule 5 without a
       deadline that uses a stored frame.
   * - ``FreedByRule``
     - Each buffer holds a frame exactly when the model does. A stored frame is freed at its own frame's
       deadline or at the fourth deadline it has been present at, never earlier and never later, unless an
       arrival overwrites it first. A deadline in its arrival cycle counts as the first.
   * - ``NumberKept``
     - A buffer holds the number of the arrival that was written to it.
   * - ``OneBufferPerNumber``
     - No two buffers hold the same number.
   * - ``CopyPerDeadline``
     - ``clusters_valid_o`` is high two cycles after the receiver registers each deadline strobe, and at
       no other time.
   * - ``CopyLatest``
     - The clusters of a deadline are present exactly when a good arrival of its number comes in the
       deadline's cycle or is held in a buffer. They are that arrival's clusters, else those of the latest
       good arrival stored for the number, and zero when absent.
   * - ``CauseAtDeadline``
     - The cause is none when the clusters are present, bad when the receiver decided a bad frame after
       the previous frame's release and no later than the frame's own release, and missing otherwise.
       The release strobe follows the release by 8 cycles and a bad decision reaches the cut point 2
       cycles after it, so the checks take the decisions seen up to 6 cycles before each release strobe.

The buffers move a cluster list as one word and treat every bit of it alike. In the proof ``CopyLatest``
therefore compares two bits of the list, bit 0 of cluster 0 and the valid bit of cluster 15, which keeps
the buffer contents small enough for PDR. In simulation it compares the whole list.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Depth
     - Result
   * - ``prove``
     - PDR (``abc pdr``)
     - Unbounded
     - Every property holds for all reachable states
   * - ``bmc``
     - Bounded model check (``abc bmc3``)
     - 40 cycles from reset
     - Every property holds in every trace of 40 cycles, with deadlines at least 4 cycles apart
   * - ``cover``
     - ``smtbmc yices``
     - 80 cycles
     - A present copy, a bad and a missing cause, a late and a replaced frame, a late arrival in a
       deadline cycle, an arrival used at once beside a stored frame, and in each buffer a replacement of
       the same number, a buffer taken from the deadline's frame, a replacement of the earliest arrival
       and the fourth deadline of a stored frame are reached, so the properties are not vacuous

The bounded task repeats the unbounded one with a second engine. It lets deadlines come 4 cycles apart
(``GAP`` = 4), so 40 cycles hold up to ten deadlines and a buffer can live through its four deadlines
several times in one trace. At the release floor a stored frame first reaches its fourth deadline in step
75, and the last buffer in step 77, which sets the depth of ``cover``. None of the properties rests on the
floor, and ``prove`` also passes with deadlines in any cycle.

All three tasks pass. On 8 cores, with the other proofs of ``make formal`` running beside them, ``prove``
took 93 seconds, ``bmc`` 136 and ``cover`` 180 on the final rules. Planted faults, each applied to a
copy of the receiver, made ``prove`` fail: freeing at the third deadline (``FreedByRule``), an age that
ignores the deadline of the arrival cycle (``FreedByRule``), a late check against the last deadline only
(``LateExact``), rule 5 taking the earliest arrival's buffer beside a deadline that uses a stored frame
(``StoredByRule``), that case counted as a replacement (``ReplacedExact``), a stored frame copied in place
of an arrival used at once (``CopyLatest``), a number compared by order in rule 3 (``ReplacedExact``), and a
bad decision in a release cycle left out of that release's frame (``CauseAtDeadline``). The first seven were
run before the causes were judged between releases instead of deadlines, on receiver logic that the change
left as it was, and the last on the final receiver. As with the other proofs, the same properties run as concurrent assertions in
every simulation, where ``StoredByRule`` is split into the written buffer of an arrival
(``StoredByRule``) and no write without one (``NothingStoredOtherwise``).

The proof leaves out the lane receiver itself (framing, CRC, time-out, sequence and cadence checks and their
events), the ``CALO_CTRL`` snapshot of each slot, the qualification under ``E_MIN``, the count, the
``absent_o`` event and reset after the start. The simulation tests of the receiver cover them against the
specification.

Coverage
--------

``make coverage`` runs a selection of module runs under Verilator with line coverage, and merges the data of
all runs with ``verilator_coverage``. The verification plan, section "Line and branch coverage", names the
selection and gives the figures. Verilator's line coverage gives one point for each block and one for each arm
of every ``if`` and ``case``. The report counts the block points as lines and the arm points as branches, for
the files in ``rtl/``. The simulation models in ``rtl/sim/`` do not count. The target fails when either figure
is below 90%, and it fails when a test of the selection fails under Verilator.

Each exclusion is a line of ``dv/coverage_exclusions.txt``: a path under ``rtl/``, an optional line or line
range, and the reason. An exclusion without a reason, or one that matches no coverage point, fails the
target. The report prints each file's figures, writes the missed lines to
``build/coverage/missed_lines.txt`` and the missed branch arms, each with its line and kind, to
``build/coverage/missed_branches.txt``.

