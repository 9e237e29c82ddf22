Interface specification
=======================

Forsythia-TF is the Level-1 track trigger of one drift-chamber sector. It takes one hit frame per 32 cycles
on six 64-bit lanes, one lane per superlayer, finds superlayer segments, pairs them into region segments,
links the region segments into roads, fits each road, and sends one status record and up to 16 track records
per frame on a 64-bit AXI4-Stream port. Registers and tables are reached over AXI4-Lite. Everything runs on
one 480 MHz clock.

This document specifies what you can see at the ports and registers. Internal units, the schedule and the
memories are described in the architecture guide. Where a number is needed for verification it is given
here, once.

Builds
------

The build is chosen by the file list. ``rtl/fsy_large.f`` gives the large build and ``rtl/fsy_small.f``
(which defines ``FSY_SMALL``) the small build. All record layouts and register addresses are the same in
both builds; fields simply hold smaller values in the small build.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Symbol
     - Large
     - Small
   * - Wires per layer
     - W
     - 256
     - 128
   * - Hit beats per lane frame
     - HB
     - 24
     - 12
   * - Slope patterns
     - S
     - 16
     - 8
   * - Two-cell positions (W / 2)
     - P
     - 128
     - 64
   * - Slope bins (S / 2)
     -
     - 8
     - 4
   * - Roads per bank (P x bins x 8)
     -
     - 8,192
     - 2,048
   * - Coefficient classes per bank
     -
     - 1,024
     - 1,024

A sector has six superlayers of six layers each. Superlayer s arrives on lane s. Region r (0 inner, 1 middle,
2 outer) pairs superlayer 2r (axial) with superlayer 2r+1 (stereo). Layers are numbered 0 to 5 and wires 0 to
W-1. There is no wrap-around: a position outside 0 to W-1 holds no hit and no segment.

Ports
-----

Every input is sampled, and every output changes, on the rising edge of ``clk_i``. A cycle number in this
document counts rising edges.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock, 480 MHz
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``lane_valid_i``
     - in
     - 6
     - Beat valid, one bit per lane, no backpressure
   * - ``lane_data_i``
     - in
     - 6 x 64
     - Beat data, packed, lane l in bits 64l+63 to 64l
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - Record beat valid
   * - ``m_axis_tready_i``
     - in
     - 1
     - Record beat ready
   * - ``m_axis_tdata_o``
     - out
     - 64
     - Record beat
   * - ``m_axis_tuser_o``
     - out
     - 4
     - Record type, merged flag, ECC error flag
   * - ``m_axis_tlast_o``
     - out
     - 1
     - Last beat of a packet
   * - ``s_axil_awvalid_i``, ``s_axil_awready_o``, ``s_axil_awaddr_i`` [19:0], ``s_axil_awprot_i`` [2:0]
     - 
     -
     - Write address channel (protection ignored)
   * - ``s_axil_wvalid_i``, ``s_axil_wready_o``, ``s_axil_wdata_i`` [31:0], ``s_axil_wstrb_i`` [3:0]
     -
     -
     - Write data channel
   * - ``s_axil_bvalid_o``, ``s_axil_bready_i``, ``s_axil_bresp_o`` [1:0]
     -
     -
     - Write response channel
   * - ``s_axil_arvalid_i``, ``s_axil_arready_o``, ``s_axil_araddr_i`` [19:0], ``s_axil_arprot_i`` [2:0]
     -
     -
     - Read address channel (protection ignored)
   * - ``s_axil_rvalid_o``, ``s_axil_rready_i``, ``s_axil_rdata_o`` [31:0], ``s_axil_rresp_o`` [1:0]
     -
     -
     - Read data channel
   * - ``irq_o``
     - out
     - 1
     - Level interrupt
   * - ``share_lower_valid_o``, ``share_lower_data_o`` [63:0], ``share_upper_valid_o``,
       ``share_upper_data_o`` [63:0]
     - out
     -
     - Segment-sharing send ports (see Segment sharing)
   * - ``share_lower_valid_i``, ``share_lower_data_i`` [63:0], ``share_upper_valid_i``,
       ``share_upper_data_i`` [63:0]
     - in
     -
     - Segment-sharing receive ports
   * - ``calo_valid_i``
     - in
     - 1
     - Cluster lane beat valid, no backpressure (see Calorimeter cluster matching)
   * - ``calo_data_i``
     - in
     - 64
     - Cluster lane beat data

Reset
-----

``rst_ni`` is asserted asynchronously and released through a two-stage synchronizer, so the block leaves
reset on the second rising edge after ``rst_ni`` rises. While the block is in reset, including those two
cycles, ``s_axil_awready_o``, ``s_axil_wready_o``, ``s_axil_arready_o``, ``s_axil_bvalid_o``,
``s_axil_rvalid_o``, ``m_axis_tvalid_o``, ``irq_o`` and the share send ports' valid are low, and lane
beats, cluster beats and share beats are ignored. A request that is
already presented when the block leaves reset is accepted in the first cycle after.

A reset clears every register to its reset value and every counter to zero, empties the output FIFO and the
error log, returns every lane receiver and the cluster receiver to hunting, forgets the expected frame number, empties
the share packet buffers and the cluster buffers and forgets their past deadlines, clears the cluster
registers, zeroes both prediction tables, forgets the kept frame and the used marks, restores the default
shift table in both banks, clears both mask banks, sets both road banks to absolute window mode, zeroes both refinement bin words, makes bank 0 active for tables and masks, disarms the spy
buffer, and starts the memory initializer. Frames in flight are lost without records. A reset during a frame
packet ends it without its trailer beat, so reset the stream receiver with the block or discard the beats
received since its last TLAST. The initializer writes zero data with valid check bits to every row of the
road, coefficient and refinement table stores (both banks) and clears the spy buffer, then sets
``STATUS.INIT_DONE``, within 2,200 cycles. Table window accesses made before that are held (no response, and
no ready for the next access of their channel) until the initializer is done, refused ones included. Register
and counter accesses of the other channel are served at once, so you can poll ``STATUS.INIT_DONE`` while a
table write waits.

Lane input
----------

Lane frame format
~~~~~~~~~~~~~~~~~

A lane frame is a header beat, HB hit beats, T time beats and a trailer beat, so it is HB + T + 2 beats
long. ``lane_valid_i`` may drop between any two beats. T is 0 to 6 in both builds. While
``DRIFT_CTRL.TIME_EN`` is clear, T is 0 and the flag bits are ignored.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Content
   * - Header
     - 63:48
     - Header marker ``0xF5A1``
   * -
     - 47:40
     - Lane id, 0 to 5 (must equal the lane it arrives on)
   * -
     - 39:32
     - Flags. With ``TIME_EN`` set, bits 34:32 hold T and bits 38:36 its complement. Bits 35 and 39, and
       every flag bit while ``TIME_EN`` is clear, are carried in the CRC and otherwise ignored
   * -
     - 31:0
     - Frame number
   * - Hit beat b (0 to HB-1)
     - 63:0
     - Bit i is wire 64 (b mod (W/64)) + i of layer b div (W/64)
   * - Time beat j (0 to T-1)
     - 63:0
     - Entry places 4j to 4j+3, place 4j+e in bits 16e+15 to 16e
   * - Trailer
     - 63:48
     - Trailer marker ``0xF5AE``
   * -
     - 47:40
     - Lane id
   * -
     - 39:32
     - Ignored, not in the CRC
   * -
     - 31:0
     - CRC-32 of the header, the hit beats and the time beats

The CRC is the Ethernet CRC-32 (reflected polynomial 0xEDB88320, initial value and final XOR 0xFFFFFFFF) over
the bytes of the header, the hit beats and the time beats, each beat taken least significant byte first. In
Python it is ``zlib.crc32(b"".join(beat.to_bytes(8, "little") for beat in [header] + hits + times))``.

Each entry of a time beat gives the drift time of one hit:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 15
     - Valid
   * - 14:12
     - Layer, 0 to 5. An entry with layer 6 or 7 names no hit
   * - 11:4
     - Wire. The small build sends bit 11 as zero, and an entry with a wire of W or more names no hit
   * - 3:0
     - Drift-time bin

A lane frame therefore has 4T entry places, at most 24. The places from 4T to 23 hold no entry, whatever an
earlier frame left in the receiver. An entry matters only when it names a hit that a segment uses, and when
two valid entries of one lane frame name the same layer and wire, the one at the lower place counts.

Input contract
~~~~~~~~~~~~~~

Each lane sends one frame per 32 cycles on average. Two trailers on one lane must be at least 26 cycles
apart, in both builds. Frames of one sector frame number should complete on all lanes within 8 cycles of
each other. A trailer that arrives less than 26 cycles after the previous trailer on its lane is counted as a
cadence error and the frame is still used.

Lane receiver
~~~~~~~~~~~~~

Each lane receiver is in one of three states. A lane is *locked* while it is in RECEIVE or IDLE.

.. list-table::
   :header-rows: 1

   * - State
     - Beat accepted
     - Outcome
   * - HUNT
     - A good header
     - RECEIVE. Every other beat is ignored.
   * - RECEIVE
     - HB hit beats, T time beats, then the trailer beat
     - At the trailer the lane *completes* the frame. A trailer with the trailer marker, this lane's id and
       the right CRC is a good completion and the lane goes to IDLE. Any other beat in the trailer position is a completion
       with a CRC error and the lane goes to HUNT.
   * - IDLE
     - A good header
     - RECEIVE. Any other beat is a framing error: the lane counts a CRC error, notes a pending CRC code and
       goes to HUNT.

A good header carries the header marker and this lane's id. While ``DRIFT_CTRL.TIME_EN`` is set it must
also carry a T of 0 to 6 with its complement in flag bits 38:36, so a single-bit error in T costs only that lane
frame. Each header is judged under the ``TIME_EN`` value of the cycle it is sampled in, and the frame keeps
that header's T to its trailer. A change of ``TIME_EN`` therefore applies from the next header on.

A locked lane that receives no beat for ``LANE_TIMEOUT`` consecutive cycles (default 32) times out and goes
to HUNT; it is not locked from the last of those cycles on. A time-out in RECEIVE discards the partial frame,
counts a time-out and notes a pending TIMEOUT code. A time-out in IDLE only unlocks the lane.

A lane holds at most two completions that no window has taken yet. A good header that arrives while the
lane holds two completions is an overrun: the new frame is dropped, the lane counts an overrun, notes a
pending OVERRUN code and goes to HUNT. A header is judged before a close of the same cycle, so it still
counts the completion that this close takes, while a header in the next cycle no longer does. A completion
discarded as late is never held.

The sequence check compares the frame number of each good completion with the number of the previous good
completion on the same lane since reset. A number that is not the previous one plus 1 (modulo 2^32) is counted
as a lane sequence error and sets the lane's ``lane_seq`` bit in the status record of the frame whose window
takes that completion. The first good completion after reset is not checked. A CRC error is not a good
completion, so the good frame after it also sets ``lane_seq``.

Sector frame assembly
~~~~~~~~~~~~~~~~~~~~~

The completion cycle of a lane frame is the cycle its trailer is sampled. The aligner collects completions
in *windows*, one per sector frame.

1. Opening. No window is open and the previous one was handed over (see Queued window) in an earlier cycle.
   Let H be the lanes that hold
   a completion and N the number of lanes that are locked or in H. The window opens in the first cycle in
   which H is not empty and holds at least ceil(N / 2) lanes. Lane events of a cycle (beats, completions,
   time-outs) count in that cycle.
2. Reference. Sort the oldest held completion of every lane in H by completion cycle, then by lane. The
   reference cycle ``t_ref`` is the completion cycle of entry number ceil(N / 2) of that list, with N taken in
   the opening cycle. It equals the opening cycle unless the window opened because lanes timed out or
   opened after the hand-over of a queued window.
3. Waiting. The lanes locked or in H at the opening are waited for.
4. Closing. The window closes in the first cycle, not earlier than the opening, in which every waited lane
   holds a completion or is no longer locked, and at the latest 8 cycles after the opening.

At the close, every lane's oldest held completion is taken, and each lane gets one status code.

.. list-table::
   :header-rows: 1

   * - Condition at the close, in this order
     - Code
     - Data
   * - Held completion from a cycle earlier than ``t_ref`` - 8
     - SKEWED (4)
     - Zero
   * - Held completion with a CRC error
     - CRC (1)
     - Zero
   * - Held good completion whose frame number differs from the sector number
     - MISALIGNED (5)
     - Zero
   * - Held good completion with the sector number
     - OK (0)
     - The lane's hits
   * - No completion, waited for and still locked
     - LATE (3)
     - Zero. The lane's next completion is discarded (counted as late, never held) unless the lane
       hunts first.
   * - No completion, a pending code noted
     - the pending code (CRC 1, TIMEOUT 2 or OVERRUN 6; the latest one if several)
     - Zero
   * - Otherwise
     - ABSENT (7)
     - Zero

A pending code stays noted until a close reports it, which is the first close at which the lane has no
completion to hand over and is not LATE. That close clears it. So the sector frame whose data an overrun or a
time-out lost carries the code, even when the lane still handed over an older completion at the close in
between. The lane codes SKEWED, CRC, MISALIGNED, LATE, TIMEOUT and OVERRUN each have a per-lane counter.

The sector frame number is the plurality of the frame numbers of the good, unskewed held completions. A tie
goes to the expected number if it is among the tied numbers, and otherwise to the number of the lowest tied
lane. With no such completion the sector number is the expected number. The expected number is the previous
released sector number plus 1. After reset it is unknown, and a window with neither a good completion nor an
expected number releases nothing: its completions are taken, the frame is counted as discarded and no record
is written, and its lane codes are not counted.

The frame's *entry lists* are handed to the refinement with its data. Lane l's list holds the 24 entry places
of its completion when its code is OK. Places from 4T up, and every place of a lane with any other code, are
empty (all 16 bits zero).

The anchor cycle ``t_anchor`` of the frame is the latest completion cycle among the completions it took that
are not SKEWED. Output timing is measured from it.

The direction of the sector number is the signed 32-bit difference d = (n - expected) mod 2^32. If d is
positive, an input-loss gap record names the frames from the expected number to n - 1 (a range may wrap
through 0) and is sent ahead of the frame's status record. If d is negative the status record sets
``restart`` and no gap is sent. Neither happens when the expected number is unknown.

The frame is released at its hand-over (see Queued window), or 24 cycles after the previous release if that
is later. The hand-over is the close unless the window is queued. Release cycles are counted on the time base
of the completion cycles, so the block's internal release strobe, which follows a fixed number of cycles
later, does not appear in the rules of this specification.

A frame uses the register values in force at its close, also when its window is queued and the frame is
released later. A register write whose response is given 8 or more cycles before the close applies to that
frame, and a write whose response is given after the close does not. A write whose response is given in
between may or may not apply, and either way the frame uses the old or the new values in every unit alike.
A response is given at the first edge that samples ``s_axil_bvalid_o`` high for the write.

Queued window
^^^^^^^^^^^^^

Every closed window is *handed over* to the frame decision, which takes its completions from the lanes and
then releases the frame or, when the window releases nothing, discards it. The block keeps at most one closed
window waiting for its hand-over. Let d be the cycle in which the previous window left the decision: its
release cycle, or its hand-over cycle when it released nothing. The hand-over comes in the later of the close
and d + 5, or at the close when no window has been handed over since reset. A window whose hand-over comes
after its close is *queued*. That happens when the window closes before d + 5, that is while the previous
frame waits for its release, within 4 cycles after that release, or within 4 cycles after the hand-over of a
window that released nothing.

A queued window is complete at its close. The completions it takes, its lane codes (LATE and pending codes
included), its sector number, its anchor and its register values are decided at the close as for any other
window. It is released by the release rule, at its hand-over or 24 cycles after the previous release,
whichever is later. Until the hand-over the following holds:

* No window opens. Completions that arrive meanwhile stay held in their lanes and count toward H, and
  toward N, only from the cycle after the hand-over, when the opening rule is applied again.
* The completions that the queued window takes still count as held for the lane receiver's overrun rule. A
  header in the hand-over cycle counts them, and a header in the cycle after it no longer does.

The window that opens after a hand-over follows rules 1 to 4 with N and H taken in its opening cycle. Its
reference cycle comes from the completion cycles of the held completions, so it can lie before the opening
cycle, and a completion held from earlier than ``t_ref`` - 8 is SKEWED. The close still comes at the latest
8 cycles after the opening, not after ``t_ref``.

Within the input contract, with every lane delivering, no window is queued. A window is queued after lane
time-outs, right after a window that released nothing, or when lanes send a frame so far apart that each
group of lanes closes a window of its own.
Then the completions of two such groups can wait through a hand-over and be taken by one window.

Frame processing
----------------

This section gives the exact computation of one frame from its released hits. The lane's hit beats become the
hit plane ``H[s][l][w]`` of superlayer s. A zero-filled lane has no hits. In a frame with a union, H is
the union of F's and F-1's planes (see Hit time windows spanning two frames).

Masks
~~~~~

Each mask bank holds a dead and a hot bit for each of the 9,216 wires (4,608 in the small build). A hot wire's
hit is removed. A dead wire's hit is removed and the wire gives a dead bit ``D[s][l][w]``. A wire that is both
is treated as dead.

Noise filter
~~~~~~~~~~~~

With bleed width b (1 to 3) and filter minimum m (0 to 6), for every layer l the bleed word is
``B[l][w] = OR of Hm[l][j] for j = w-b .. w+b within 0 .. W-1``, where ``Hm`` is the masked hit plane. Let
``C[w]`` be the number of layers with ``B[l][w]`` set. A masked hit at ``(l, w)`` is kept when ``C[w] >= m``.
The kept hits form ``F``. Dead bits are neither counted nor filtered.

Segment finder
~~~~~~~~~~~~~~

Pattern k of the active shift table holds six signed offsets ``o[k][l]`` in -4 to +3. For cell w and pattern k
let ``R`` be the number of layers l with ``F[l][w + o[k][l]]`` set and ``Dc`` the number with
``D[l][w + o[k][l]]`` set. The effective count is ``R + min(Dc, dead credit)``. The layer-hit vector has bit l
set when ``F[l][w + o[k][l]]`` is set.

The default table, in both banks after reset, is ordered by slope and takes layer 0 as reference. The small
build uses patterns 0 to 7. Pattern 4 is the reference documents' example pattern.

.. list-table::
   :header-rows: 1

   * - Pattern
     - Offsets, layers 0 to 5
     - Pattern
     - Offsets, layers 0 to 5
   * - 0
     - 0, 0, 0, -1, -1, -2
     - 8
     - 0, 0, 0, 0, 0, -1
   * - 1
     - 0, -1, -1, -2, -2, -2
     - 9
     - 0, -1, -1, -1, -1, -1
   * - 2
     - 0, -1, 0, -1, -1, -2
     - 10
     - 0, -1, 0, -1, 0, -1
   * - 3
     - 0, -1, -1, -2, -1, -2
     - 11
     - 0, 0, 0, 0, 0, 0
   * - 4
     - 0, 0, 0, -1, -1, -1
     - 12
     - 0, -1, 0, -1, 0, 0
   * - 5
     - 0, -1, -1, -1, -1, -2
     - 13
     - 0, 0, 0, 0, 1, 0
   * - 6
     - 0, -1, 0, -1, -1, -1
     - 14
     - 0, -1, 0, 0, 0, 0
   * - 7
     - 0, 0, 0, -1, 0, -1
     - 15
     - 0, 0, 1, 0, 1, 0

These are the wire sequences of straight tracks through hexagonally staggered layers, where a track at wire
coordinate x in layer 0 with slope m cells per layer hits wire ``floor(x + m l - 0.5 (l mod 2) + 0.5)`` in
layer l. The large table holds every sequence for m from -0.29 to 0.10, and the small table every sequence
for m from -0.26 to -0.17.

Suppressor
~~~~~~~~~~

For each cell the best count is the highest effective count over all patterns. ``lo`` and ``hi`` are the
lowest and highest pattern indexes that reach it, and the cell's layer-hit vector is that of ``lo``. A cell
passes when its best count is at least the superlayer minimum (4 to 6). A passing cell w is suppressed when
cell w+1 passes with a best count greater than or equal to its own, or when cell w-1 passes with a higher
best count. All cells are judged on the unsuppressed counts. Cells that pass and are not suppressed are the
superlayer segments. Two neighbouring cells never both survive, so two-cell position ``w div 2`` holds at most
one segment.

Region pairer
~~~~~~~~~~~~~

For region r, each axial segment at wire ``wa`` is tried against the stereo segment at ``ws = wa + p - 8`` for
p = 0 to 15 (when ``ws`` lies in 0 to W-1). With slope tolerance t, the pair is a candidate when
``lo_a <= hi_s + t``, ``lo_s <= hi_a + t``, and ``count_a + count_s`` is at least the region minimum. The
candidate with the highest sum wins and a tie goes to the lower p. The region segment holds ``wa``, p, the
sum, ``lo_a``, ``lo_s`` and both layer-hit vectors. Its wire list is ``cell + o[lo][l]`` for every layer l set
in the vector.

The slope tolerance resets to 7. The stereo wires are skewed by 6 degrees relative to the axial wires (as in
"A Massively Parallel Track-Finding System for the Level 2 Trigger in the CLAS Detector at CEBAF", section
I), so the stereo image of a straight track is offset from its axial image by a fraction of a wire and its
slope differs slightly. The two superlayers then often reach their best count with patterns several indexes
apart, and a tolerance of 1 loses about 40% of real pairs. In the small build the default tolerance accepts
every pair of slopes.

At the default settings the pairer must keep at least 99% of the tracks whose axial and stereo segments are
both found. A track's segment is found when a superlayer segment lies within one cell of the track's layer-0
wire in that superlayer. The track is kept when a region segment of its region has ``wa`` within one cell of
the axial layer-0 wire and ``wa + p - 8`` within one cell of the stereo layer-0 wire.

Compactor
~~~~~~~~~

The region segments of a region are taken in ascending ``wa`` and the first 8 are kept. The region count is
the number found, saturating at 15, and the region overflow flag is set when more than 8 were found. The
position of a kept segment is ``wa div 2``. A frame with a union keeps its new segments first (see Old
segments at the compactor).

Drift-time refinement
~~~~~~~~~~~~~~~~~~~~~

Each kept region segment gives two superlayer segments: the axial one at cell ``wa`` of superlayer 2r with
pattern ``lo_a`` and the axial layer-hit vector, and the stereo one at cell ``wa + p - 8`` of superlayer 2r+1
with pattern ``lo_s`` and the stereo vector. Each gets a correction c in 1/16 cell and a refined bit, from the
entry list of its superlayer's lane and from the frame's mask bank (``MASK_BANK`` of its status record).

For a segment at cell w with pattern k, the hit wire of layer l is ``w + o[k][l]``. A layer is *timed* when
its bit is set in the layer-hit vector and a valid entry of the list names that layer and hit wire (the lowest
such place counts). The reference layer is the first timed layer in the order 2, 3, 1, 4, 0, 5. With t the
drift-time bin of the reference layer's entry,

``c = N[k][0] + s * Dist[t] - N[k][l]``, with s = +1 when ``N[k][l] >= 0`` and s = -1 otherwise,

where ``Dist`` is the distance table and ``N[k][l]`` the nominal crossing of layer l in pattern k, a signed
5-bit value in 1/16 cell relative to the hit wire. ``s * Dist[t] - N[k][l]`` is the track's offset from the
pattern's nominal crossing in the reference layer, and adding ``N[k][0]`` carries it to layer 0, so c is the
refined offset of the track's layer-0 coordinate from the cell w. The segment is then refined. A segment with
no timed layer, and every segment of a frame whose ``DRIFT_CTRL.REFINE_EN`` snapshot is clear, has c = 0 and
is not refined.
``REFINE_EN`` is a datapath register, taken by each frame at its close (see Sector frame assembly) like the
thresholds.

The distance table has 16 unsigned 4-bit entries in 1/16 cell. The defaults are set by reset in both banks:
``Dist[t] = floor(8 t / 15 + 1/2)``, rising from 0 at bin 0 to half a cell at bin 15, and ``N[k][l]`` the
mean crossing of layer l over the straight tracks that give pattern k, with the track positions and slopes of
the build's track generator (slopes -0.29 to 0.10 cells per layer in the large build, -0.26 to -0.17 in the
small build), rounded to 1/16 cell. A track at layer-0 wire coordinate x with slope m crosses layer l at
``x + m l - 0.5 (l mod 2)`` in that layer's wire coordinate, and the crossing relative to the hit wire lies in
-1/2 to +1/2 cell.

.. list-table:: Default nominal crossings in 1/16 cell, layers 0 to 5
   :header-rows: 1

   * - Pattern
     - Large build
     - Small build
   * - 0
     - 5, -7, -4, 0, 4, 7
     - 4, -8, -4, 0, 4, 8
   * - 1
     - -7, -4, 0, 4, 7, -5
     - -8, -4, 0, 4, 8, -4
   * - 2
     - 1, 5, -6, -2, 2, 6
     - 1, 5, -7, -2, 2, 6
   * - 3
     - -6, -2, 2, 6, -5, -1
     - -6, -2, 2, 7, -5, -1
   * - 4
     - 6, -6, -2, 2, 6, -6
     - 5, -7, -2, 2, 7, -5
   * - 5
     - -4, 1, 6, -6, -1, 4
     - -3, 1, 6, -6, -1, 3
   * - 6
     - -1, 4, -6, 0, 6, -4
     - 1, 6, -5, 0, 5, -6
   * - 7
     - 4, -6, 0, 6, -4, 1
     - 6, -5, 0, 5, -6, -1
   * - 8
     - 5, -4, 2, -7, 0, 6
     -
   * - 9
     - -6, 0, 7, -2, 4, -5
     -
   * - 10
     - -3, 5, -4, 4, -5, 3
     -
   * - 11
     - 4, -4, 4, -4, 4, -4
     -
   * - 12
     - -4, 5, -2, 7, 0, -7
     -
   * - 13
     - 5, -2, 7, 0, -7, 2
     -
   * - 14
     - -2, 7, 0, -7, 2, -5
     -
   * - 15
     - 7, 0, -7, 2, -5, 4
     - 

For a refined segment, ``w + c / 16`` estimates the cell coordinate of the track in layer 0, where the
unrefined estimate is w. The test sender gives every hit of a generated track the bin t whose
``Dist[t]`` is nearest to the track's distance from the wire in 1/16 cell (the lower bin on a tie), and gives
noise hits random bins. It fills the entry places of a lane frame with the track hits in track order and layer
order, then with noise hits in wire order, and stops at 24. T is the smallest number of beats that holds the
entries. With a time on every hit of 1,000 generated tracks, the RMS of the refined estimate's error must be
at most half the RMS of the unrefined estimate's error.

Road linker
~~~~~~~~~~~

Linking runs when the frame's track enable snapshot, ``CTRL.TRACK_EN`` and ``STATUS.INIT_DONE`` at its close
(see Sector frame assembly), is set. Otherwise the status record sets ``tracking_off`` and the frame has no
tracks.

For each kept inner segment in list order, the eight road entries at key ``{wa div 2, lo_a div 2}`` of the
frame's table bank are read. Entry e matches when it decodes without a double-bit error, its valid bit is set,
its middle window holds a middle candidate and its outer window holds an outer candidate. A window with
low position ``low`` and length field ``len`` covers positions ``low`` to ``low + len`` (length 1 to 8).
The candidates are the kept segments of the region, and with segment sharing the halo segments (see
Linking with the halo, which also gives the window start in relative mode). The matched middle and outer
segments are the candidates with the lowest position in their windows. In a frame with a union the pick
follows the inner segment's seen bit, and repeats are not reported (see Repeats).
Matches are ordered by inner segment, then entry. The first 16 are the frame's tracks, and the track overflow
flag is set when there were more. The row of every kept inner segment is read, also after the 16th track. An
entry with a double-bit error is ignored, and a double-bit error in any of the eight entries of a row that the
frame reads sets ``road_ded``, whether or not the entry is valid.

Track fitter
~~~~~~~~~~~~

Each track reads the 21 coefficients of its class from the frame's table bank. The offsets are 14-bit signed
values in 1/16 cell, measured from references that all roads share. ``c_ra`` and ``c_rs`` are the corrections
of the axial and stereo segments of the track's region segment in region r (in, mid, out), zero for a halo
segment, whose ``wa`` lies in the extended range:

.. list-table::
   :header-rows: 1

   * - Offset
     - Value
   * - x0
     - ``16 (wa_in - W/2) + c_in_a``
   * - x1
     - ``16 (p_in - 8) + c_in_s - c_in_a``
   * - x2
     - ``16 (wa_mid - wa_in) + c_mid_a - c_in_a``
   * - x3
     - ``16 (p_mid - 8) + c_mid_s - c_mid_a``
   * - x4
     - ``16 (wa_out - wa_in) + c_out_a - c_in_a``
   * - x5
     - ``16 (p_out - 8) + c_out_s - c_out_a``

For each code c (momentum, polar, azimuth) with signed 16-bit base ``B_c`` and coefficients ``K_c,i``,
``acc = B_c * 4096 + sum of K_c,i * x_i``, and the code is ``(acc + 2048) >> 12`` (arithmetic shift),
saturated to the signed 16-bit range. With every correction zero the codes are those of a fit of the cell
offsets with 8 fractional bits, so coefficient tables keep their meaning with refinement off. Every track of a
frame uses that frame's own corrections. The saturation bit of the track is set when any of the three codes saturated. A
double-bit error in any of the class's eleven words sets the track's three codes to zero, sets its
``coef_error`` bit (with the saturation bit clear) and sets ``coef_ded`` in the status record.

Segment sharing
---------------

Sectors tile the wire coordinate and form a ring, so every block has two neighbours. This sector's wire 0 lies
next to wire W-1 of the *lower* neighbour, and its wire W-1 next to wire 0 of the *upper* neighbour, with the
hexagonal stagger continuing across the edge. A track whose inner region segment lies near an edge can have
its middle or outer region segment in the neighbour. Each block therefore sends the region segments of its
two edge bands to its neighbours, receives theirs, and links its own inner segments against its own middle
and outer segments and the neighbours' bands, which together are the frame's *halo*.

A track is reported only by the block that owns its inner region segment, so a track is never reported by
two blocks. Region segments are not paired across an edge: the axial and stereo segments of a region segment
lie in one sector. Inner segments of the halo are not linked, and halo segments get no drift-time
correction. With ``SHARE_CTRL`` at its reset value the send ports stay idle and every record is what it is
without this feature.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``share_lower_valid_o``, ``share_lower_data_o``
     - out
     - 1, 64
     - Send port toward the lower neighbour (the band of this sector's lower edge)
   * - ``share_upper_valid_o``, ``share_upper_data_o``
     - out
     - 1, 64
     - Send port toward the upper neighbour (the band of this sector's upper edge)
   * - ``share_lower_valid_i``, ``share_lower_data_i``
     - in
     - 1, 64
     - Receive port from the lower neighbour, which sends the band of its upper edge
   * - ``share_upper_valid_i``, ``share_upper_data_i``
     - in
     - 1, 64
     - Receive port from the upper neighbour, which sends the band of its lower edge

The ports have no backpressure. In a ring, block i's upper send port drives block i+1's lower receive port,
and block i's lower send port drives block i-1's upper receive port. While the block is in reset the send
ports are low and the receive ports ignore their beats.

Bands and packets
~~~~~~~~~~~~~~~~~

The *band* of an edge is the 8 two-cell positions nearest to it: positions 0 to 7 at the lower edge and
P-8 to P-1 at the upper edge, in both builds. Band position j (0 to 7) is position j at the lower edge and
P-8+j at the upper edge. The band is taken from the region pairer's results before the compactor's cap, so a
region segment in the band is shared even when the cap drops it at home. For region r (1 middle, 2 outer)
and band position j, the field is 6 bits: valid (bit 5), bit 0 of ``wa`` (bit 4) and p (bits 3:0). A
position holds at most one region segment, because two neighbouring axial cells never both survive. A field
without a region segment is zero.

A packet is three beats on consecutive cycles. The 96-bit band vector holds the field of region r and band
position j in bits 6f+5 to 6f with f = 8 (r - 1) + j.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Content
   * - Header
     - 63:48
     - Share marker ``0xF5C3``
   * -
     - 47:44
     - Lane-OK bits of superlayers 2 to 5, superlayer s in bit 44+s-2: set when the sender's lane code of
       that superlayer was OK for the frame, and for a frame with a union also for the frame before it
   * -
     - 43:41
     - Zero when sent, ignored when received
   * -
     - 40
     - Edge described: 0 the sender's lower edge, 1 its upper edge
   * -
     - 39:32
     - Zero when sent, ignored when received
   * -
     - 31:0
     - Sector frame number
   * - Band
     - 63:0
     - Band vector bits 63:0
   * - Last
     - 31:0
     - Band vector bits 95:64
   * -
     - 63:32
     - CRC-32 of the header, the band beat and bits 31:0 of the last beat

The CRC is the lane frames' CRC over those 20 bytes, each beat least significant byte first. In Python it is
``zlib.crc32(header.to_bytes(8, "little") + band.to_bytes(8, "little") + (last & 0xFFFFFFFF).to_bytes(4,
"little"))``.

Sending
~~~~~~~

Every released frame whose ``SHARE_CTRL.SEND_EN`` snapshot is set sends one packet on each send port: the
lower port sends the lower edge's band with edge 0 and the upper port the upper edge's band with edge 1.
Frames are sent in release order, with at least 21 idle cycles between packets. The packet's timing depends
on its release only. Its *send cycle* ``t_send``, the edge at which a receive port wired directly to it
samples its last beat, is ``t_anchor + 41`` in the large build and ``t_anchor + 33`` in the small build for a
frame that every lane completes within its window and that waits for no earlier release. A frame released w cycles later sends w
cycles later. A frame released with ``SEND_EN`` clear has a send cycle too, which the receive deadline below
uses, but sends nothing.

Receiving
~~~~~~~~~

Each receive port checks its beats. A valid beat that arrives while the port expects no packet is taken as a
header. A header is good when it carries the share marker and the edge that the port expects (1 at the
lower receive port, 0 at the upper one). The two beats after a good header must arrive in the next two
cycles, and the last one must carry the right CRC. Then the packet is *good*. Otherwise the packet is *bad*:
a header with the wrong marker or edge, a good header followed by a cycle without a beat, or a wrong CRC. A
bad packet is counted and discarded, and the port expects a new header from the next cycle on, so a valid
beat after a gap is taken as a header again. A bad packet is decided in the cycle of its header (wrong
marker or edge), of the first missing beat, or of its last beat (wrong CRC).

Good packets are kept in two packet buffers per port. Frame numbers are matched by equality only, never
by order, because the sector number may restart.

Each released frame F has a *deadline* at each receive port, the cycle ``t_send + K`` with K = 12, where
``t_send`` is F's own send cycle. A packet *arrives* in the cycle its last beat is sampled. At F's deadline
the packet numbered F, if one arrived no later than the deadline, becomes F's halo of that edge and its
buffer, if it was stored, is freed. A packet that is not used at the deadline of F, and that had arrived
no later than the deadline of the frame released before F, is freed at F's deadline, so every packet is freed at
the latest at the second deadline after its arrival. A packet up to one frame early is therefore still used,
and one for a frame that this block never releases holds a buffer no longer than two deadlines. The buffers
act in the same way whatever ``SHARE_CTRL`` holds.

A good packet is handled in the cycle it arrives, together with a deadline of the same cycle:

1. It is *late* when its number equals the number of one of the last two frames whose deadlines lie before
   its arrival. It is discarded and counted late.
2. Otherwise it is counted good. When a deadline in its cycle is that of the frame it is numbered for, the
   deadline uses it at once. It is stored nowhere and evicts nothing. A stored packet with the same
   number is freed at that deadline, and the new packet's band is the one used.
3. Otherwise, when a buffer holds a packet with the same number, the new packet replaces it.
4. Otherwise, when a buffer is free, the new packet takes it.
5. Otherwise both buffers are full. When a deadline in the same cycle uses one of the stored packets, the
   new packet takes that packet's buffer, and the deadline still uses the packet that the buffer held.
   When no deadline falls in the cycle, or its deadline uses no stored packet, the new packet replaces the
   packet that arrived earlier.

The REPLACED counter counts the replacements of rules 3 and 5, one for each packet overwritten while still
held, including one that the same cycle's deadline would free at its second deadline. Taking the buffer of
the packet that a deadline uses is not a replacement, and a packet used at once counts only as good.

A packet of frame F is thus used when it arrives no later than ``t_send + K`` and is late when it arrives
later, with no cycle left open. A packet sent by a neighbour with the same schedule and an anchor up to K
cycles later, over a link of a few cycles, is in time.

Halo
~~~~

At the deadline, each edge of the frame gets a halo state, which is kept with the frame.

.. list-table::
   :header-rows: 1

   * - Receive enable of the edge (frame snapshot) and packet
     - Present
     - Complete
     - Cause
   * - Clear
     - no
     - no
     - none (0)
   * - Set, packet with all four lane-OK bits set
     - yes
     - yes
     - none (0)
   * - Set, packet with a lane-OK bit clear
     - yes
     - no
     - degraded (3)
   * - Set, no packet, and the port decided a bad packet after the previous frame's deadline and no later
       than this one (after reset, since the reset)
     - no
     - no
     - bad (2)
   * - Set, no packet, otherwise
     - no
     - no
     - missing (1)

The halo segments of a present edge take part in linking. A degraded halo is used as it is. The causes go
into the frame summary, the complete bits into status beat 1, and every enabled edge without a present
halo counts as missing. With ``SHARE_CTRL.RECV_LOWER_EN`` or ``RECV_UPPER_EN`` clear, the frame uses no halo
of that edge, and its packet, if any, is still taken from the buffers at the deadline.

The halo extends the positions to -8 to P+7. Band position j of the lower neighbour's packet is position
j - 8, and band position j of the upper neighbour's packet is position P + j. A halo segment's axial wire is
``wa = 2 x position + bit`` in this extended range, so the lower halo holds wires -16 to -1 and the upper
halo wires W to W+15, and its p is the field's p.

Linking with the halo
~~~~~~~~~~~~~~~~~~~~~

Each road bank has a window mode, absolute (the reset value) or relative, written like a road and swapped
with the roads by ``TABLE_SWAP`` (see Windows and Banks and swaps). For an inner segment at position k, a
road window with low position field L (7 bits) starts at

* ``L_eff = L`` in absolute mode, and
* ``L_eff = k + sext7((L - k) mod 128)`` in relative mode, where sext7 reads a 7-bit value as signed
  (-64 to 63).

The window covers positions ``L_eff`` to ``L_eff + len`` in the extended range. In relative mode a window
within 63 positions of k means what it means in absolute mode, and a window may reach the halo. In absolute
mode only the upper halo can be reached. The candidates of a middle or outer window are the kept segments of
the region and the halo segments of that region from the present edges. The matched segment is the
candidate with the lowest position in the window, as without sharing, and the lower halo lies below
position 0. A window beyond the halo, or in the halo of an edge that is not present, finds nothing there.
The road format, the road count and the order of the tracks do not change.

A halo segment's corrections are zero and it is not refined, so a track through a halo segment has track
beat bit 63 clear. The fitter uses its ``wa`` and p in the extended coordinates, so for example
``x2 = 16 (wa_mid - wa_in) - c_in_a`` for a halo middle segment. Every offset stays within 14 bits signed.

Hit time windows spanning two frames
------------------------------------

A track's drift times spread its hits over up to two consecutive frames, so a track whose hits straddle a
frame boundary may reach no threshold in either frame. In two-frame mode the segment search of frame F runs
on the hits of frames F-1 and F together, and a track that frame F-1 already reported is not reported again.
With ``WINDOW_CTRL`` at its reset value every record is what it is without this feature.

Window control
~~~~~~~~~~~~~~

``WINDOW_CTRL`` holds three datapath fields, taken by each frame at its close like the other datapath
registers (see Sector frame assembly). Its reset value is 0, which is the mode off.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``TWO_FRAME_EN``
     - 0
     - Two-frame mode
   * - ``POS_TOL`` (D_pos)
     - 5:4
     - Position tolerance, 0 to 3 two-cell positions
   * - ``PHI_TOL`` (D_phi)
     - 9:8
     - Phi offset tolerance, 0 to 3

Every value of the fields is in range. The testbench measures its figures at D_pos = 1 and D_phi = 2, which
you should use unless your tracks call for others.

The kept frame and the union
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The block keeps the *kept frame*: the raw hits of the last released frame, after zero-fill and before the
masks, with its sector frame number and its lane codes. The kept frame is loaded with F's own raw hits at
every release, whatever the mode, so the mode can be switched on for any frame. A reset and a window that
releases nothing (FRAMES_DISCARDED) leave no kept frame. A window releases nothing only while the expected
number is unknown, so at the ports this happens only before the first release after a reset.

At the release of frame F the *union* is formed when all of these hold:

* ``TWO_FRAME_EN`` is set in F's snapshot,
* a kept frame exists, that is a frame was released after the last reset and no window released nothing
  since that release, and
* the kept frame's number is F - 1 modulo 2^32.

The kept frame is then frame F-1, the frame released just before F. With a union, the hit plane of every
superlayer is the OR of F's raw hits and F-1's raw hits. Without one it is F's raw hits alone. So after an
input-loss gap, a restart, a discarded window or a reset there is no union, and a zero-filled lane of either
frame adds nothing for its superlayer. The masks, the noise filter, the dead-wire credit, the segment search,
the suppressor and the pairer then work on the union with F's own register values and F's mask and shift
table bank, exactly as they work on one frame. Status beat 1 bit 63 is set when F's union was formed.

The union changes nothing else of F. Its lane codes, ``lane_seq``, frame number and gap records are F's own.
Drift-time refinement uses F's own entry lists only, so a hit that arrived in F-1 has no entry in F and the
reference-layer search passes over it unless F has an entry for the same layer and wire. The spy buffer's raw
hit rows hold the hit planes that the masks saw, which is the union when it was formed.

With a union, the lane-OK bit that F's share packets send for superlayer s is set only when the lane codes of
superlayer s were OK in both F and F-1, so a neighbour receiving a union that lacks half of a superlayer
counts its halo as degraded. Without a union it is F's lane code alone.

Old segments at the compactor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A union finds again every region segment of F-1, so with a union the compactor keeps the new segments first.
A region segment of F at position k with phi offset p is *old* when F's union was formed and F-1's kept list
of the same region holds a segment at position k' with phi offset p' where ``|k - k'| <= D_pos`` and
``|p - p'| <= D_phi``. Every other segment is *new*. D_pos and D_phi are F's snapshot.

The compactor keeps the new segments in ascending position, up to 8, and fills the remaining places with the
old segments in ascending position. The kept list is then in ascending position. The region count is still
the number of region segments found, new and old, and the overflow flag is still set when more than 8 were
found, so it is set whenever a segment is dropped. Without a union every segment is new and the rule is the
one of the Compactor section.

Repeats
~~~~~~~

The road linker records, for each frame, which region segments the frame's matches used. A match *marks* its
segments when it becomes one of the frame's tracks or when it is a repeat (below). A match dropped by the
16-track cap marks nothing. A marked inner segment is the kept inner segment of the match's row, and a marked
middle or outer segment is the kept or halo segment that the match picked. Each mark holds the segment's
region, its position in the extended range (-8 to P+7) and its phi offset. With tracking off a frame marks
nothing. A reset clears the marks.

A segment of frame F, a kept segment of any region or a halo segment of the middle or outer region, is *seen*
when F's union was formed and F-1 marked a segment of the same region at position k' with phi offset p' where
``|k - k'| <= D_pos`` and ``|p - p'| <= D_phi``, with k and k' in the extended range, so halo and kept
segments compare alike. D_pos and D_phi are F's snapshot. Without a union no segment is seen.

Each window's pick follows the seen bit of its row's inner segment:

* a row whose inner segment is seen takes the lowest-position seen candidate of the window, if the window
  holds one, and otherwise the lowest-position candidate, and
* a row whose inner segment is not seen takes the lowest-position candidate that is not seen, if the window
  holds one, and otherwise the lowest-position candidate.

Without a union this is the rule of the Road linker section. A match whose inner segment and both picked
segments are seen is a *repeat*. A repeat is not reported, takes no track place, does not count toward the
16-track cap, the track count or the track overflow flag, and is counted in ``REPEATS``. It is not
fitted, so it reads no coefficients and adds nothing to COEF_SEC or COEF_DED. It still marks its
segments, so a track found in F-2, F-1 and F is reported in F-2 only. The other matches are ordered and capped
as in the Road linker section, and a match on a road that F-1 matched with other segments is not a repeat.

The rule works on segments, not on roads, because a track found from part of its hits in F-1 often has another
inner slope bin, and so another road, than with all its hits in F. It has two costs:

* a new track of F whose inner, middle and outer segments each lie within the tolerances of segments that F-1
  marked is suppressed as a repeat, or is matched with such segments, and
* a track whose segments found in F-1 and F lie farther apart than the tolerances is reported in both frames.

Marks are set in the linker, whatever becomes of the frame's records later. When the output FIFO drops frame
F-1, a track that F finds again is still a repeat, so it is reported in neither frame, and the gap record names
F-1.

Counters
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Sector counter
     - Counts
   * - UNION_FRAMES (21)
     - Released frames whose union was formed
   * - UNION_MISSES (22)
     - Released frames with ``TWO_FRAME_EN`` set in their snapshot and no union
   * - REPEATS (23)
     - Repeat matches, one for each

UNION_FRAMES and UNION_MISSES count a frame's event at edge r + 11, where r is the frame's release cycle.
This holds in both builds and for every release, also one that waits for a hand-over or for the 24-cycle
floor. REPEATS counts the repeats of a road row a few cycles after the row is read, so every event of a frame
has been counted when its status record leaves. Nothing of this feature goes into the frame summary or the
error log.

Polar-angle refinement
----------------------

The axial superlayers see a track in projection onto the sector midplane. A track at polar angle θ and
azimuth φ crosses the axial wires as a track at atan(tan θ cos φ) would, so the fitted polar code carries an
error that is even in φ, which no fit linear in the offsets can remove. The refinement adds to each fitted
polar code a correction read from a table by the fitted polar and azimuth codes. With ``POLAR_CTRL.EN`` at its
reset value every track record is what it is without this feature, and only the trailer beat (see Trailer
beat) is added to each frame packet.

Refinement
~~~~~~~~~~

``POLAR_CTRL.EN`` is a datapath bit, taken by each frame like the other datapath registers (see Sector frame
assembly). A frame with the bit set in its snapshot refines every track that has no coefficient error, with
the refinement table and the bin word of the frame's table bank. The bin word holds the polar base ``Bp`` and
the azimuth base ``Ba`` (signed 16-bit) and the polar shift ``sp`` and the azimuth shift ``sa`` (0 to 15).
For a track with fitted polar code ``p`` and azimuth code ``a`` (signed 16-bit), all arithmetic exact and
every shift of a signed value arithmetic (rounding toward minus infinity):

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - ``dp``, ``da``
     - ``p - Bp`` and ``a - Ba``, 17-bit signed
   * - Polar bin ``i``
     - ``dp >>> sp``, clamped to 0 to 31
   * - Azimuth bin ``j`` and fraction ``f``
     - With ``q = da >>> sa``: ``j = 0`` and ``f = 0`` when ``q < 0``, ``j = 31`` and ``f = 2^sa - 1``
       when ``q > 31``, else ``j = q`` and ``f = da - q 2^sa``
   * - Table word
     - Word ``32 i + j`` of the frame's bank: ``V`` in bits 15:0 and ``S`` in bits 31:16, both signed
   * - Correction ``c``
     - ``V + ((S f) >>> sa)``, within 17 bits signed
   * - Refined polar code
     - ``p + c``, saturated to the signed 16-bit range

The momentum and azimuth codes, the road address and the refined bit 63 pass unchanged. When the sum
saturates the track's saturation bit is set; otherwise it keeps the fitter's value. An all-zero table word
is a valid codeword with ``V = S = 0``, so it gives no correction, and a table that software has not loaded
changes nothing.

A track with ``coef_error`` set passes unchanged and reads no table word. A frame with ``EN`` clear in its
snapshot reads no table word, and its tracks pass unchanged. Each other track reads one table word.

Table and bin words
~~~~~~~~~~~~~~~~~~~

Each table bank has 1,024 words of 32 bits (32 polar bins by 32 azimuth bins) and one bin word, in the table
window (see Windows). The refinement table and the bin words belong to the table bank pair with the roads and
coefficients, so ``CTRL.TABLE_SWAP`` swaps all of them at once and a frame bins and reads in one bank. Load
both of a bank's bin words and its table before the swap that makes the bank active. Table words are (39,32)
SECDED codewords in a RAM that the scrubber walks (see Memory protection). The bin words are registers
without check bits, like the road window mode, and the scrubber does not read them. A reset and the memory
initializer leave every table word and both bin words zero.

A single-bit error in a table word that a track reads is corrected and counted in ``POLAR_SEC``, and it
changes no record. A double-bit error sets the track's three codes to zero and its ``coef_error`` bit, with
the saturation bit clear and the other bits unchanged, counts ``POLAR_DED`` and sets ``polar_ded`` in the
frame's trailer beat. Both reach the frame's summary (bits 15 and 16), and through it the error log and the
spy trigger, and their counts set interrupt causes 4 and 5. ``coef_ded`` in the status record stays the
coefficient store's own flag.

Calorimeter cluster matching
----------------------------

The calorimeter trigger sends the clusters of each sector frame on a seventh lane, the cluster lane. Every
fitted track of a frame is compared with the clusters of the same frame, and the frame packet reports, for each
track, whether a cluster lies in the track's window at the calorimeter face and which one. With
``CALO_CTRL.EN`` at its reset value every record is what it is without this feature, apart from the match
beat (see Match beat), which is then zero.

Cluster lane
~~~~~~~~~~~~

The cluster lane is a 64-bit input, ``calo_valid_i`` and ``calo_data_i``, with valid and no backpressure. Its
frames have the hit lanes' format (see Lane frame format) with lane id 6 and 16 cluster beats in place of the
hit beats, so a cluster frame is 18 beats long. It has no time beats, whatever ``DRIFT_CTRL.TIME_EN`` holds,
and the header's flag bits 39:32 are carried in the CRC and otherwise ignored. The trailer's CRC-32 covers the
header and the 16 cluster beats, computed as for a hit lane.

.. list-table::
   :header-rows: 1

   * - Cluster beat bits
     - Field
   * - 63
     - Valid
   * - 62:48
     - Carried in the CRC, otherwise ignored
   * - 47:32
     - Energy, unsigned
   * - 31:16
     - Azimuth code at the calorimeter face, signed, in the units of the track's azimuth code
   * - 15:0
     - Polar code at the calorimeter face, signed, in the units of the track's polar code

The cluster index is the beat's place in the frame, 0 to 15.

The cluster receiver follows the hit lanes' rules (see Lane receiver): the states HUNT, RECEIVE and IDLE, a
good header with the header marker and lane id 6, the time-out of ``LANE_TIMEOUT`` cycles, the sequence check
and the cadence check of 26 cycles. It has its own lane counters (see Counters). The overrun rule does not
apply, because every good completion is handled at once (below). A frame is *bad* when the receiver completes
it with a CRC error (decided in the cycle its trailer is sampled), when it sees a framing error in IDLE
(decided in the cycle of that beat) or when it times out in RECEIVE (decided in the last cycle of the
time-out). A good completion *arrives* in the cycle its trailer is sampled.

The cluster lane plays no part in the aligner's windows. Nothing it does moves a hit frame's close, release
or latency.

Input contract
~~~~~~~~~~~~~~

The cluster frame of sector frame F should complete no earlier than 32 cycles before F's ``t_anchor`` and no
later than ``t_anchor``, so that the last input beat of a frame is a hit lane's and the latency keeps its
meaning. A cluster frame that completes later but no later than F's cluster deadline is still used, outside
the contract. Cluster trailers must be at least 26 cycles apart, like a hit lane's.

Cluster buffers and the deadline
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Good cluster frames wait in four buffers, each with its 32-bit frame number. Frame numbers are matched by
equality only, never by order, because the sector number may restart.

Each released frame F has a *cluster deadline*, the cycle of its halo deadline ``t_send + K`` (see
Receiving). For a frame that waits for no earlier release this is ``t_anchor + 53`` in the large build and
``t_anchor + 45`` in the small build, and a frame released w cycles later has its deadline w cycles later.
The deadline exists with ``SHARE_CTRL`` and ``CALO_CTRL`` at any value. At F's deadline the cluster frame
numbered F, if one arrived no later than the deadline, is copied into F's *cluster register* and its buffer,
if it was stored, is freed. A cluster frame that is not used at the deadline of F, and that arrived no later
than the deadline of the frame released three frames before F, is freed at F's deadline. A frame for a
number that this block never releases therefore holds a buffer up to the fourth deadline after its arrival.
The buffers act in the same way whatever ``CALO_CTRL`` holds.

A good cluster frame is handled in the cycle it arrives, together with a deadline of the same cycle:

1. It is *late* when its number equals the number of one of the last two frames whose deadlines lie before
   its arrival. It is discarded and counted in ``CALO_LATE``.
2. Otherwise, when a deadline in its cycle is that of the frame it is numbered for, the deadline uses it at
   once. It is stored nowhere and evicts nothing. A stored frame with the same number is freed at that
   deadline.
3. Otherwise, when a buffer holds a frame with the same number, the new frame replaces it.
4. Otherwise, when a buffer is free, the new frame takes it.
5. Otherwise all four buffers are full. When a deadline in the same cycle uses one of the stored frames, the
   new frame takes that frame's buffer, and the deadline still uses the frame that the buffer held. When no
   deadline falls in the cycle, or its deadline uses no stored frame, the new frame replaces the frame that
   arrived earliest.

``CALO_REPLACED`` counts the replacements of rules 3 and 5, one for each stored frame overwritten, including
one that the same cycle's deadline would free. A frame that replaces another is a new arrival in its own
cycle, for the choice of the earliest arrival and for the deadline that frees it. A frame that arrives four
or more deadlines ahead of its own is therefore freed before its deadline, even with buffers free. Taking the buffer of the frame that a deadline uses is not a
replacement. A frame for F that arrives after F's deadline is late, with no cycle left open. A bad frame is
stored nowhere.

Clusters of a frame
~~~~~~~~~~~~~~~~~~~

The cluster register of F holds, from F's deadline until F has left the matching, the 16 clusters of the
copied frame and F's cluster state. The clusters are *present* when a cluster frame was copied. Otherwise
they are absent and every cluster of the register is invalid. The cause of absent clusters is judged at the
deadline:

.. list-table::
   :header-rows: 1

   * - Cluster frame at F's deadline
     - Present
     - Cause
   * - Copied
     - yes
     - none (0)
   * - None, and the receiver decided a bad frame after the release of the frame released before F and no
       later than F's release (after reset, since the reset)
     - no
     - bad (2)
   * - None, otherwise
     - no
     - missing (1)

Release cycles are those of Sector frame assembly, so for a frame whose lanes all complete within its window
and that waits for no earlier release the window of bad decisions ends at its ``t_anchor``. The causes are judged by releases rather than by
deadlines because a cluster frame of F completes before the deadline of the frame before F under the input
contract. With frames 32 cycles apart, a bad cluster frame decided exactly 32 cycles before F's ``t_anchor``
is decided in the release cycle of the frame before F and counts for that frame.

Late, replaced and out-of-sequence cluster frames are counted. They give no cause to any frame, and only the
cluster lane's sequence and cadence errors raise interrupt causes (9 and 10, see Interrupt).

A cluster *qualifies* for F when it is valid and its energy is at least ``E_MIN`` of F's snapshot. The
comparison is made with F's own snapshot, whenever the cluster frame arrived, so a write of ``E_MIN`` between
the arrival and F's close applies to F.

Prediction table
~~~~~~~~~~~~~~~~

Each table bank holds a prediction table of 32 entries. Entry ``e = 16 c + b`` serves charge c (0 for a
momentum code of zero or more, 1 for a negative one) and momentum bin b. An entry holds four 16-bit fields:

.. list-table::
   :header-rows: 1

   * - Field
     - Kind
   * - ``Op``, polar offset
     - signed
   * - ``Oa``, azimuth offset
     - signed
   * - ``Hp``, polar half-window
     - unsigned
   * - ``Ha``, azimuth half-window
     - unsigned

The table is reached through its window (see Windows) and belongs to the table bank pair with the roads,
coefficients and refinement table, so ``CTRL.TABLE_SWAP`` swaps it with them. It is held in registers
without check bits and is not scrubbed. A reset zeroes both banks. An entry that is all zero has a window of
only the track's own codes, so a cluster matches only at exactly the track's polar and azimuth codes.

Matching
~~~~~~~~

``CALO_CTRL`` holds the enable ``EN``, the energy minimum ``E_MIN`` and the momentum shift ``MOM_SHIFT``, all
datapath fields taken by each frame like the other datapath registers (see Sector frame assembly). A frame
with ``EN`` set in its snapshot matches each of its tracks, after the polar-angle refinement, with the
prediction table of its table bank and its own cluster register. For a track with momentum code ``m``, polar
code ``p`` and azimuth code ``a`` (signed 16-bit, ``p`` as refined), all arithmetic exact:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - Charge ``c``
     - 1 when ``m < 0``, else 0
   * - Momentum bin ``b``
     - ``min(15, |m| >> MOM_SHIFT)``, with ``|m|`` taken in 17 bits (``|-32768| = 32768``)
   * - Entry
     - ``16 c + b`` of the frame's bank
   * - Prediction ``Pp``, ``Pa``
     - ``p + Op`` and ``a + Oa``, 17-bit signed, not saturated
   * - ``dp_i``, ``da_i`` of cluster i
     - ``cp_i - Pp`` and ``ca_i - Pa``, 18-bit signed, with the cluster's polar and azimuth codes
   * - In window
     - cluster i qualifies, ``|dp_i| <= Hp`` and ``|da_i| <= Ha``
   * - Distance ``d_i``
     - ``|dp_i| + |da_i|``
   * - Match
     - the in-window cluster with the smallest ``d_i``, the lowest index on a tie

A track has no match when no cluster is in its window, when the frame's clusters are absent, when the track
has ``coef_error`` set (a coefficient or refinement table double-bit error) or when the frame's ``EN`` is
clear. Several tracks may match one cluster. Each matched track is counted in ``TRACKS_MATCHED``.

A track's record is not changed by the matching. The match goes into the frame's match beat and trailer.

With tracking off, a frame with ``EN`` set still gives its cluster state in the trailer, and has no match.

Output records
--------------

Packets and TUSER
~~~~~~~~~~~~~~~~~

Every beat is 64 bits. TLAST marks the last beat of a packet. ``m_axis_tvalid_o``, data, TUSER and TLAST hold
steady while TVALID is high and TREADY is low.

.. list-table::
   :header-rows: 1

   * - TUSER bits
     - Field
     - Meaning
   * - 1:0
     - kind
     - 0 status or trailer, 1 track, 2 gap by FIFO overflow, 3 gap by input loss
   * - 2
     - merged
     - Gap record extended when the gap queue was full
   * - 3
     - ecc_error
     - The beat had an uncorrectable error in the output FIFO

.. list-table::
   :header-rows: 1

   * - Packet
     - Beats
   * - Frame
     - Status beat 0, status beat 1, one track beat per track, the match beat, then the trailer beat:
       4 + n beats for n tracks, at most 20
   * - Gap
     - One gap beat

The match beat and the trailer beat have kind 0 like the status beats. The trailer is the frame packet's only
beat with TLAST.

Status beat 0
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - Sector frame number
   * - 49:32
     - Lane codes, lane l in bits 32+3l+2 to 32+3l
   * - 55:50
     - ``lane_seq``, lane l in bit 50+l
   * - 58:56
     - Region overflow, region r in bit 56+r
   * - 59
     - Track overflow
   * - 60
     - ``road_ded``
   * - 61
     - ``coef_ded``
   * - 62
     - ``tracking_off``
   * - 63
     - ``restart``

Status beat 1
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 41:0
     - Superlayer segment counts, superlayer s in bits 7s+6 to 7s, saturating at 127
   * - 53:42
     - Region counts, region r in bits 42+4r+3 to 42+4r
   * - 58:54
     - Track count, 0 to 16
   * - 59
     - Table bank of the frame
   * - 60
     - Mask bank of the frame
   * - 61
     - Lower halo complete
   * - 62
     - Upper halo complete
   * - 63
     - Union formed (see The kept frame and the union)

With tracking off, the track count, track overflow, ``road_ded`` and ``coef_ded`` are zero. The halo
complete bits and the summary's halo causes are given also with tracking off.

Track beat
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - Momentum code, signed
   * - 31:16
     - Polar code, signed
   * - 47:32
     - Azimuth code, signed
   * - 50:48
     - Road entry
   * - 53:51
     - Road slope bin (``lo_a div 2`` of the inner segment)
   * - 60:54
     - Road position (``wa_in div 2``)
   * - 61
     - Saturated
   * - 62
     - ``coef_error``
   * - 63
     - Refined: all six superlayer segments of the track were refined (never for a track through a halo
       segment)

Trailer beat
~~~~~~~~~~~~

The trailer carries what the frame learns after its status beats have been formed.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - ``POLAR_CTRL.EN`` of the frame's snapshot
   * - 1
     - ``polar_ded``: a track of the frame read a refinement table word with a double-bit error
   * - 2
     - ``CALO_CTRL.EN`` of the frame's snapshot
   * - 3
     - Clusters present (see Clusters of a frame)
   * - 5:4
     - Cause of absent clusters: 0 none, 1 missing, 2 bad
   * - 10:6
     - Number of qualifying clusters, 0 to 16
   * - 15:11
     - Zero
   * - 31:16
     - Matched mask, bit 16+t set when track t has a match
   * - 63:32
     - Zero

Bits 63:3 are zero when ``CALO_CTRL.EN`` of the snapshot is clear, so bits 63:2 are then zero, whatever the
cluster lane delivered. With tracking off the trailer still gives bits 0 and 2 to 10, and bit 1 and the
matched mask are zero.

Match beat
~~~~~~~~~~

The match beat comes after the last track beat, or after status beat 1 when the frame has no track. Bits
4t+3 to 4t hold the index of track t's matched cluster. They are zero for a track without a match and for
the places from n up, so the match beat is zero when ``CALO_CTRL.EN`` of the snapshot is clear. The matched
mask in the trailer tells a match of cluster 0 from no match.

Gap beat
~~~~~~~~

Bits 31:0 hold the first and bits 63:32 the last frame number of the range. The range runs upward from first
to last modulo 2^32.

Latency
~~~~~~~

The last beat of a frame packet, its trailer, is transferred exactly ``L = 157`` cycles after ``t_anchor``, at
any track count, with segment sharing, two-frame mode, drift-time refinement, polar-angle refinement and
cluster matching each on or off, and whenever the cluster frame arrives, provided ``m_axis_tready_i`` has been high and no older beat is waiting in the output FIFO. The
frame's own input-loss gap record, one beat just ahead of the status beat, does not count as older. When all
lanes complete within the window, ``t_anchor`` is the last input beat of the frame, so the latency from the
last input beat to the last output beat is L for every frame.

A frame is *late* when its packet enters the FIFO after its entry cycle (see Output FIFO). A late frame is sent
as soon as it can be, in order, and is counted in ``LATE_FRAMES``. The cycle of a late frame is not specified.
Packets enter in release order, one beat a cycle, and the first beat of a packet (its input-loss gap record,
if it has one) enters at the earliest in the cycle after the previous packet's last beat. A frame whose entry
cycle comes before that cycle is therefore late. This happens only when its anchor lies less than its own
packet's length, gap record included, after the previous frame's anchor, for example when one lane completes
alone just after a close and the other lanes send nothing for that frame.

The pipeline keeps every other frame on time while its release comes at most 40 cycles after its anchor, so
apart from that case only a frame whose window closed after lane time-outs, or the frame released after it,
can be late. Whether a frame released more than 40 cycles after its anchor is late depends on the pipeline and
is not specified. A frame held back only by TREADY or by older packets in the FIFO is not late.

Output FIFO
~~~~~~~~~~~

The FIFO holds 64 frame packets. A packet enters the FIFO in the cycle three cycles before its first beat is
due at the port (for a frame that is on time, ``t_anchor + L - n - 2`` for a packet of n beats, and one cycle
earlier for its input-loss gap record). A frame packet counts from its entry until the cycle after its last
beat is transferred, so a packet whose last beat is transferred in the cycle another enters still counts.
With TREADY held low exactly 64 frame packets are kept and the 65th frame is dropped. A frame
packet that finds 64 packets in the FIFO is dropped whole. Gap records take no frame slot. The FIFO has room
for 128 gap records besides 64 frame packets of the largest size (20 beats), 1,408 beats in all.

Dropped frames form *drop runs*. A run covers consecutive frame numbers only. It is closed when a frame
arrives whose number does not continue it, when a frame packet is accepted, or when a frame packet leaves the
FIFO. An input-loss gap record closes an open drop run as it enters, so the run's record goes ahead of it. A
closed run becomes a FIFO-overflow gap record naming its first and last frame. Every gap record,
whether from a drop run or an input loss, takes its place in the output order at the time it is formed and
leaves after every packet formed before it and before every packet formed after it. When the 128 gap places
are in use, gap records wait in a gap queue of four. While any gap record waits there, frame packets are
dropped. A frame packet that continues an open drop run while all 128 gap places are in use is dropped as
well, because the run's record could not be placed ahead of it. It joins the run, and the run's last frame
becomes its number. If the queue is full a new gap record is merged into the newest queued one: that record's last
frame becomes the new record's last frame and its merged bit is set. A merged record is the one case where a
gap record covers frame numbers that were delivered.

Every input frame number therefore yields exactly one status record, in order, or lies in exactly one gap
record. Each dropped frame is counted in ``FIFO_DROPPED``, each merge in ``GAP_MERGES``.

Each stored beat is protected by SECDED. A single-bit upset changes no output and is counted in ``FIFO_SEC``.
A double-bit upset sends the beat as read with TUSER ``ecc_error`` set, counts ``FIFO_DED`` and logs the
event.

Registers
---------

AXI4-Lite
~~~~~~~~~

The slave holds one write address, one write data and one read address. ``s_axil_awready_o`` is high
while it holds no write address, ``s_axil_wready_o`` while it holds no write data and ``s_axil_arready_o``
while it holds no read address. Each ready is a register output, which changes only at a rising edge and
never in response to a valid in the same cycle. An address or data is held from its handshake until the
response of its access has been taken, so the write address and data may be accepted in different cycles,
in either order. A write is accepted at the later of its two handshakes.

A read and a write are served independently and may be in progress together. A register or counter access
responds within 4 cycles, counted from the edge that accepts it to the first edge that samples its response
valid high, whatever the other channel holds. Such a write raises ``s_axil_bvalid_o`` at the second edge after
its acceptance and takes effect at that edge. Such a read raises ``s_axil_rvalid_o`` at the third edge after
its acceptance and returns the state left by every write accepted at the same edge as the read or earlier,
and by no write accepted later. When a read and a write reach one address in the same cycle the write therefore
takes effect first: the read returns a register's new value, the error log after a LOG_POP and zero for a
counter cleared by ``CTRL.COUNTER_CLEAR``.

Table window accesses of both channels share one path to the tables, which takes one access at a time in
the order of acceptance, the write first when both are accepted at the same edge. A table window access
responds within 64 cycles after initialization.

A write gets SLVERR and has no effect when its address is unmapped, its strobes are not all set, it targets a
read-only register or the spy window, a field is out of its range, or it targets a table bank that is not
writable (see Banks and swaps). A read of an unmapped address returns zero with SLVERR. Reserved bits read as
zero and are ignored on write. All offsets are byte addresses. An address with either of its two lowest bits
set is unmapped.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x46535954
     - Identification
   * - 0x004
     - BUILD
     - RO
     - build
     - 15:0 wires per layer, 23:16 slope patterns, 27:24 minor version (5), 31:28 major version (1)
   * - 0x008
     - SIZES
     - RO
     - build
     - 15:0 roads per bank, 31:16 coefficient classes per bank
   * - 0x00C
     - CTRL
     - RW
     - 0
     - 0 TRACK_EN. Command bits, write 1 to act, read as 0: 8 TABLE_SWAP, 9 MASK_SWAP, 10 COUNTER_CLEAR,
       11 SPY_ARM, 12 SPY_REQUEST
   * - 0x010
     - STATUS
     - RO
     - 0
     - 0 INIT_DONE, 1 TABLE_SWAP_PENDING, 2 MASK_SWAP_PENDING, 3 TABLE_BANK and 4 MASK_BANK (the bank that
       the latest released frame uses), 5 SPY_ARMED, 6 SPY_FROZEN, 13:8 lanes locked, 14 cluster lane
       locked, 22:16 frame packets in the output FIFO
   * - 0x014
     - SL_MIN
     - RW
     - 0x24924
     - Superlayer minimum, superlayer s in bits 3s+2 to 3s, 4 to 6
   * - 0x018
     - REGION_MIN
     - RW
     - 0x888
     - Region minimum, region r in bits 4r+3 to 4r, 8 to 12
   * - 0x01C
     - DEAD_CREDIT
     - RW
     - 2
     - 2:0 dead credit, 0 to 6
   * - 0x020
     - FILTER
     - RW
     - 0x22
     - 1:0 bleed width, 1 to 3. 6:4 filter minimum, 0 to 6
   * - 0x024
     - SLOPE_TOL
     - RW
     - 7
     - 3:0 slope tolerance, 0 to 15
   * - 0x028
     - LANE_TIMEOUT
     - RW
     - 32
     - 5:0 time-out in cycles, 8 to 40
   * - 0x02C
     - SCRUB_CTRL
     - RW
     - 0x101
     - 0 enable. 11:4 interval, 1 to 255, one scrub read per interval x 16 cycles in each store
   * - 0x030
     - IRQ_STATUS
     - W1C
     - 0
     - Sticky causes, see Interrupt
   * - 0x034
     - IRQ_ENABLE
     - RW
     - 0
     - One enable per cause
   * - 0x038
     - SPY_TRIGGER
     - RW
     - 0
     - 18:0 frame summary bits that freeze an armed spy buffer
   * - 0x03C
     - SPY_FRAME
     - RO
     - 0
     - Frame number of the frozen capture
   * - 0x040
     - LOG_STATUS
     - RO
     - 0
     - 5:0 entries held (0 to 32), 31:16 entries lost, saturating
   * - 0x044
     - LOG_HEAD0
     - RO
     - 0
     - Oldest entry, frame number or row address
   * - 0x048
     - LOG_HEAD1
     - RO
     - 0
     - Oldest entry, 31 valid, 30:28 kind, 18:0 summary
   * - 0x04C
     - LOG_POP
     - WO
     -
     - Any write removes the oldest entry (no effect when empty). Reads as zero
   * - 0x050
     - DRIFT_CTRL
     - RW
     - 0
     - 0 TIME_EN, time beats in lane frames, taken by each receiver at each header. 1 REFINE_EN,
       drift-time refinement, taken by each frame at its close (see Sector frame assembly)
   * - 0x054
     - SHARE_CTRL
     - RW
     - 0
     - 0 SEND_EN, 1 RECV_LOWER_EN, 2 RECV_UPPER_EN (see Segment sharing). Datapath bits, taken by each
       frame at its close (see Sector frame assembly)
   * - 0x058
     - WINDOW_CTRL
     - RW
     - 0
     - 0 TWO_FRAME_EN, 5:4 POS_TOL, 9:8 PHI_TOL (see Window control). Datapath bits, taken by each frame
       at its close (see Sector frame assembly)
   * - 0x05C
     - POLAR_CTRL
     - RW
     - 0
     - 0 EN, polar-angle refinement (see Polar-angle refinement). Datapath bit, taken by each frame at its
       close (see Sector frame assembly)
   * - 0x060
     - CALO_CTRL
     - RW
     - 0
     - 0 EN, cluster matching. 7:4 MOM_SHIFT, 0 to 15. 31:16 E_MIN (see Matching). Datapath fields, taken
       by each frame at its close (see Sector frame assembly)
   * - 0x100
     - Lane counters
     - RO
     - 0
     - Lane l, counter k at 0x100 + 0x20 l + 4 k, the cluster lane as lane 6
   * - 0x200
     - Sector counters
     - RO
     - 0
     - Counter k at 0x200 + 4 k
   * - 0x300
     - Share counters
     - RO
     - 0
     - Receive port e (0 lower, 1 upper), counter k at 0x300 + 0x20 e + 4 k

Out-of-range fields are refused, never clamped. The whole write then has no effect.

Let r be the edge at which ``s_axil_rvalid_o`` rises for a STATUS read. Bits 13:8 and 14 give the lock state
of the lanes in cycle r - 2, except that a lane whose good header is an overrun (see Lane receiver) can show
as locked in the cycle of that header and the next. Bits 22:16 count the frame packets that entered the FIFO
at or before edge r - 1 and whose last beat was not transferred at or before it.

Counters
~~~~~~~~

Every counter is 32 bits and saturates at 0xFFFFFFFF.

.. list-table::
   :header-rows: 1

   * - k
     - Lane counter
     - k
     - Sector counter
   * - 0
     - CRC errors (bad trailer, framing error)
     - 0
     - FRAMES_RELEASED
   * - 1
     - Time-outs in RECEIVE
     - 1
     - FRAMES_DISCARDED (no frame number)
   * - 2
     - Sequence errors
     - 2
     - INPUT_GAPS (input-loss records)
   * - 3
     - Cadence errors
     - 3
     - RESTARTS
   * - 4
     - Overruns
     - 4
     - FIFO_DROPPED (frames)
   * - 5
     - LATE codes and late completions discarded
     - 5
     - GAP_MERGES
   * - 6
     - SKEWED codes
     - 6
     - REGION_OVERFLOWS (frames)
   * - 7
     - MISALIGNED codes
     - 7
     - TRACK_OVERFLOWS (frames)
   * -
     -
     - 8, 9
     - ROAD_SEC, ROAD_DED (pipeline reads, per word read)
   * -
     -
     - 10, 11
     - COEF_SEC, COEF_DED (pipeline reads, per word read, so once for each track that reads the word)
   * -
     -
     - 12, 13
     - FIFO_SEC, FIFO_DED (per beat)
   * -
     -
     - 14, 15
     - SPY_SEC, SPY_DED (bus reads, per word)
   * -
     -
     - 16, 17
     - SCRUB_SEC, SCRUB_DED (per word)
   * -
     -
     - 18
     - LATE_FRAMES
   * -
     -
     - 19
     - FRAMES_SENT (frame packets transferred, counted at their trailer beat)
   * -
     -
     - 20
     - TRACKS_SENT (track records transferred)
   * -
     -
     - 21
     - UNION_FRAMES (frames with a union)
   * -
     -
     - 22
     - UNION_MISSES (frames in two-frame mode without a union)
   * -
     -
     - 23
     - REPEATS (repeat matches, see Repeats)
   * -
     -
     - 24, 25
     - POLAR_SEC, POLAR_DED (refinement table words read by tracks, per word read)
   * -
     -
     - 26
     - CALO_ABSENT (frames with ``CALO_CTRL.EN`` in their snapshot whose clusters were absent, counted at
       the deadline)
   * -
     -
     - 27
     - CALO_LATE (good cluster frames discarded as late)
   * -
     -
     - 28
     - CALO_REPLACED (stored cluster frames overwritten, see Cluster buffers and the deadline)
   * -
     -
     - 29
     - TRACKS_MATCHED (tracks with a match, counted by the matching whether or not the packet is kept, no
       later than the frame's trailer beat is presented to the FIFO. Whether the matches of a frame in
       flight at a ``COUNTER_CLEAR`` are counted before or after the clear is not specified)

The cluster lane's counters 0 to 3 count as a hit lane's, and its counters 4 to 7 read zero. A cluster frame
that is late, replaced or out of sequence is counted in CALO_LATE, CALO_REPLACED or the lane's sequence errors,
and is not logged. These counters count with the feature off as well.

Each receive port has five share counters.

.. list-table::
   :header-rows: 1

   * - k
     - Share counter
   * - 0
     - GOOD: packets that passed the checks and were not late
   * - 1
     - BAD: packets discarded by the checks (marker, edge, missing beat, CRC)
   * - 2
     - LATE: good packets discarded as late
   * - 3
     - MISSING: frames with the edge enabled and no packet at the deadline
   * - 4
     - REPLACED: stored packets overwritten by a newer one (see Receiving)

A share counter counts its event in the same way as a sector counter, two register stages after it.

An event passes two register stages in the register block before its counter counts it. FRAMES_SENT counts a
frame packet when its last beat is transferred and TRACKS_SENT counts each track beat transferred. A beat
transferred at edge t is counted at edge t + 3. A counter read returns the counter as it stands after one
edge from the edge at which its address is accepted up to the edge at which ``s_axil_rvalid_o`` rises, so a
read whose address is accepted at edge t + 3 or later includes that beat.

``CTRL.COUNTER_CLEAR`` zeroes every counter at the edge at which ``s_axil_bvalid_o`` rises for its write. The
clear wins over an event that a counter would count at that same edge, and that event is lost. For FRAMES_SENT
and TRACKS_SENT it is a beat transferred 3 cycles before that edge. Beats transferred earlier are counted
before the clear and later ones after it. A read whose address is accepted after the write's response sees
no event from before the clear. The clear leaves the error log and its lost count alone.

Frame summary and error log
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each released frame has a summary word, used by the error log and the spy trigger.

.. list-table::
   :header-rows: 1

   * - Bit
     - Meaning
   * - 0
     - A lane code is CRC, TIMEOUT, LATE, SKEWED, MISALIGNED or OVERRUN
   * - 1
     - An input-loss gap precedes the frame
   * - 2
     - ``restart``
   * - 3
     - A ``lane_seq`` bit is set
   * - 4
     - Region overflow
   * - 5
     - Track overflow
   * - 6, 7
     - Road single-bit, double-bit error read by the frame
   * - 8, 9
     - Coefficient single-bit, double-bit error read by the frame
   * - 10
     - The frame was late (``LATE_FRAMES``)
   * - 12:11
     - Cause of the lower halo: 0 none (complete, or the edge disabled), 1 missing, 2 bad, 3 degraded
   * - 14:13
     - Cause of the upper halo, coded the same way
   * - 15, 16
     - Refinement table single-bit, double-bit error read by the frame
   * - 18:17
     - Cause of absent clusters when ``CALO_CTRL.EN`` of the frame's snapshot is set: 0 none, 1 missing,
       2 bad. Zero when the bit is clear

The summary is formed when the frame's trailer beat enters the FIFO, because the refinement of the frame's
last tracks ends after its status beats have entered. The log holds 32 entries, oldest first. A frame whose
summary is not zero adds an entry (kind 0, LOG_HEAD0 the frame number, summary as above) in the cycle in which
its trailer beat is presented to the FIFO, whether the FIFO keeps or drops the packet. Entries
formed in the same cycle are logged in the order frame, scrub, FIFO, spy. A scrub error adds an entry (kind 1 roads,
kind 2 coefficients, kind 5 refinement table, LOG_HEAD0 holds the RAM index in bits 19:16 and the row in bits
11:0, summary bit 0 single, bit 1 double). The RAM index is the road entry, the coefficient word or 0 for the
refinement table, and the row is ``{bank, position, slope bin}`` for roads, ``{bank, class}`` for
coefficients and ``{bank, polar bin, azimuth bin}`` for the refinement table. Scrub errors of several stores found in one
cycle are logged, and counted, one a cycle: roads, then coefficients, then the refinement table. An uncorrectable FIFO beat adds
kind 3 and an uncorrectable spy word kind 4, both with summary bit 1 set. LOG_HEAD0 holds the FIFO beat address
or the spy word's bus byte address. A kind-3 entry is formed when its beat is read from the FIFO store, which can be
some cycles before the beat is transferred, so its place among the frame entries of later frames is not
specified.
When the log is full a new entry is lost and counted in LOG_STATUS. Of the entries formed in one cycle the
later ones in that order are lost first, and a LOG_POP in the same cycle makes room for one of them.
LOG_HEAD1 bit 31 is clear when the log is empty.

Interrupt
~~~~~~~~~

``irq_o`` is high while any IRQ_STATUS bit is set together with its IRQ_ENABLE bit. A cause sets its bit
at the time the table gives. *At the summary* is when the frame's summary is formed (see Frame summary and
error log), and *when counted* is the edge at which the event's counter counts it (see Counters). Writing 1
clears a bit, and an event in the same cycle wins, so the bit stays set.

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
     - Set
   * - 0
     - Lane error (any lane code CRC, TIMEOUT, LATE, SKEWED, MISALIGNED or OVERRUN)
     - At the summary
   * - 1
     - Input-loss gap
     - At the summary
   * - 2
     - FIFO drop
     - When counted
   * - 3
     - Region or track overflow
     - At the summary
   * - 4
     - Corrected ECC error anywhere (any SEC counter event, the refinement table's included)
     - When counted
   * - 5
     - Uncorrectable ECC error anywhere (any DED counter event)
     - When counted
   * - 6
     - Error log entry lost
     - When the entry is lost
   * - 7
     - Spy buffer frozen
     - At the freeze
   * - 8
     - Late frame
     - When counted
   * - 9
     - Lane sequence error or restart
     - When counted for a sequence error of any lane, the cluster lane included, also for a completion that
       no window takes. At the summary for a restart
   * - 10
     - Cadence error on any lane, the cluster lane included
     - When counted
   * - 11
     - Halo not complete on an enabled edge (a frame summary with a halo cause)
     - At the summary
   * - 12
     - Clusters absent with cluster matching enabled (a frame summary with a cluster cause)
     - At the summary

Register write against a hardware update
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Software and hardware never write the same bit except in IRQ_STATUS (the event wins), the counters (the
clear wins) and the log (a pop and a new entry in one cycle both take effect). A command bit acts once per
write. A swap command while the same swap is pending has no further effect and gets OKAY.

Tables
------

Windows
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Window
     - Address
     - Word
   * - Shift table
     - 0x01000 + 0x100 bank + 4 k, k below S
     - Six 3-bit signed offsets, layer l in bits 3l+2 to 3l
   * - Nominal crossings
     - 0x01040 + 0x100 bank + 4 k, k below S
     - Six 5-bit signed crossings ``N[k][l]``, layer l in bits 5l+4 to 5l
   * - Distance table
     - 0x01080 + 0x100 bank + 4 j, j below 2
     - ``Dist[8j + i]`` in bits 4i+3 to 4i
   * - Masks
     - 0x04000 + 0x4000 bank + 0x2000 type + 4 (48 s + 8 l + j), type 0 dead, 1 hot, j below W/32
     - Bit i is wire 32j + i of layer l of superlayer s
   * - Roads
     - 0x20000 + 0x8000 bank + 4 (64 position + 8 bin + entry), position below P, bin below S/2
     - Road entry
   * - Road window mode
     - 0x30000 + 4 bank
     - Bit 0 the window mode of the road bank: 0 absolute, 1 relative (see Linking with the halo)
   * - Coefficients
     - 0x40000 + 0x10000 bank + 0x40 class + 4 j, j below 11
     - Coefficients 2j (bits 15:0) and 2j+1 (bits 31:16); word 10 holds coefficient 20 and reads zero above
   * - Refinement table
     - 0x60000 + 0x1000 bank + 4 (32 polar bin + azimuth bin)
     - ``V`` in bits 15:0, ``S`` in bits 31:16 (see Refinement)
   * - Refinement bin words
     - 0x62000 + 0x10 bank + 4 j, j below 2
     - Word 0: ``Bp`` in bits 15:0, ``Ba`` in bits 31:16. Word 1: ``sp`` in bits 3:0, ``sa`` in bits 7:4
   * - Prediction table
     - 0x63000 + 0x100 bank + 8 entry + 4 j, entry below 32, j below 2
     - Word 0: ``Op`` in bits 15:0, ``Oa`` in bits 31:16. Word 1: ``Hp`` in bits 15:0, ``Ha`` in bits 31:16
       (see Prediction table)
   * - Spy hits
     - 0x80000 + 0x40 row + 8 lane + 4 half, row below HB
     - Half 0 bits 31:0, half 1 bits 63:32 of the captured hit beat
   * - Spy segments
     - 0x81000 + 0x40 s + 4 j, j below W/32
     - Bit i is set when cell 32j + i of superlayer s is a segment
   * - Spy region lists
     - 0x82000 + 0x40 region + 8 entry + 4 half, entry below 8
     - Kept region segment, 37 bits in half 0 (bits 31:0) and half 1 (bits 36:32): 36 valid, 35:28 ``wa``,
       27:24 p, 23:20 sum, 19:16 ``lo_a``, 15:12 ``lo_s``, 11:6 axial and 5:0 stereo layer-hit vector
       (layer l in bit l)
   * - Spy status
     - 0x83000 + 4 k, k below 4
     - Status beat 0 bits 31:0, 63:32, status beat 1 bits 31:0, 63:32
   * - Spy entries
     - 0x84000 + 0x40 lane + 4 j, j below 12
     - Entry places 2j (bits 15:0) and 2j+1 (bits 31:16) of the lane's entry list
   * - Spy halos
     - 0x85000 + 0x10 edge + 4 j, j below 4
     - Words 0 to 2 the band vector of the halo, bits 32j+31 to 32j, as received (zero when the packet was
       not present). Word 3: bit 0 present, bit 1 complete, bits 3:2 cause
   * - Spy clusters
     - 0x86000 + 8 cluster + 4 half, cluster below 16, and 0x86080
     - The cluster register's cluster beat, half 0 bits 31:0, half 1 bits 63:32 with bits 62:48 zero (all
       zero when the clusters were absent). Word 0x86080: bit 0 present

An address whose index lies past its table is unmapped.

Road entry: bit 0 valid, 7:1 middle low position, 10:8 middle length minus 1, 17:11 outer low position,
20:18 outer length minus 1, 30:21 class, 31 zero.

Coefficient order: 0 momentum base, 1 to 6 the momentum coefficients of x0 to x5, 7 polar base, 8 to 13 polar
coefficients, 14 azimuth base, 15 to 20 azimuth coefficients.

Banks and swaps
~~~~~~~~~~~~~~~

Roads, their window modes, coefficients, the refinement table and its bin words, and the prediction table
form one table bank pair and swap together. Masks, shift tables, nominal crossings and
distance tables form the other pair. Each pair has an active bank, which new frames use, and a shadow bank, which you write.

Writing ``CTRL.TABLE_SWAP`` (or ``MASK_SWAP``) makes the swap pending. The shadow bank becomes active for
the first frame that the swap reaches by the rule for register writes (Sector frame assembly), and that frame
and all later ones use it. Frames released before keep their bank to the end.
The swap completes, and the pending bit clears, when the last frame on the old bank has left the cluster
matching (tables) or the drift-time refinement (masks), which every frame passes through also with
``CALO_CTRL.EN``, ``POLAR_CTRL.EN`` or ``REFINE_EN`` clear. A table write that waited for the swap therefore never reaches a
track of a frame on the old bank. Without a release the swap stays pending.

A table write to the active bank, or to either bank of a pair while its swap is pending, gets SLVERR and has
no effect. Reads of either bank are always allowed. The status record names the banks each frame used.

Memory protection
~~~~~~~~~~~~~~~~~

Road, coefficient and refinement table words are (39,32) SECDED codewords built as the SECDED guide
describes. A single-bit upset
in any stored word changes no output. A double-bit upset is seen only by the frame that reads the word (flags
in its status record and, for a coefficient, in its track) or by the scrubber, which logs it and flags no
frame.

The scrubber reads one stored word of each store every ``SCRUB_CTRL.interval x 16`` cycles while enabled. It
walks the RAMs of a row, then the rows of both banks, and after a disable it resumes where it stopped. The
three stores are walked at the same time, so a full pass takes the largest store's word count times the
period:

.. list-table::
   :header-rows: 1

   * - Store
     - Words, both banks
     - Full pass at the reset interval of 16
   * - Roads, large build
     - 16,384
     - 4,194,304 cycles (8.7 ms)
   * - Roads, small build
     - 4,096
     - 1,048,576 cycles (2.2 ms)
   * - Coefficients, both builds
     - 22,528
     - 5,767,168 cycles (12.0 ms)
   * - Refinement table, both builds
     - 2,048
     - 524,288 cycles (1.1 ms)

A single-bit error is written back corrected and counted. A double-bit error is counted and logged
and left in place. A scrub read-modify-write never has a bus access to the same store between its read and its
write-back, so a bus write to a row that the scrubber is correcting always leaves the bus write's data. Pipeline
reads of a store take priority over scrub and bus accesses. A frame that reads a word in the cycles of its
scrub may read it before or after the write-back, so whether that frame counts the single-bit error is not
specified. Bus reads of table words return corrected data without error responses.

Spy buffer
~~~~~~~~~~

Writing ``CTRL.SPY_ARM`` arms the spy buffer and unfreezes it. While armed it captures every released frame:
the hit planes that the masks saw (the raw hits after zero-fill, or the union), the entry lists, the superlayer segment bitmaps, the
kept region lists, the two halos, the cluster register and the status beats. A halo's band vector is captured when the edge is
present, also when the packet was degraded. The capture of the first frame whose summary has a bit set in SPY_TRIGGER, or of the
first frame that ``CTRL.SPY_REQUEST`` reaches, is frozen. ``SPY_REQUEST`` also arms the buffer when it is
not armed. Both commands and SPY_TRIGGER reach frames by the rule for register writes (Sector frame
assembly), so an arm, a request or a trigger answered after a window has closed applies from the next frame
on. At the freeze the buffer disarms, sets ``SPY_FROZEN`` and interrupt cause 7, and SPY_FRAME holds the frame
number. The spy windows read the frozen capture and read zero when nothing is frozen. A spy window read
returns the capture in force at a cycle between its acceptance and its response. Until the memory
initializer is done the buffer captures nothing, so an armed buffer ignores the frames released before then
and stays armed.

Each frame is judged at its summary, when its trailer beat enters the FIFO, under the arming, request and
trigger in force at its close. A frame
that closed before an arm can therefore still freeze the buffer after the arm has been answered, and it
then sets cause 7 and SPY_FRAME as any freeze does. That freeze ends, with the buffer armed, at the latest
when the first frame that the arm reaches is judged. An arm or a request that finds the buffer not armed
sets ``SPY_ARMED`` and clears ``SPY_FROZEN`` at once.

Error cases
-----------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Bad CRC or markers on the trailer, or any corrupt beat
     - Completion with a CRC error. It counts for window timing, the lane gets CRC and zero data, the receiver
       hunts and rejoins on the next good header.
   * - All lanes of a frame with CRC errors
     - The frame is released under the expected number with six CRC codes (or discarded when the expected
       number is unknown).
   * - Non-header beat where a header is expected, including a header whose T and complement disagree or
       give T = 7 while ``TIME_EN`` is set
     - CRC error counted, pending CRC code, hunt (ignored in HUNT).
   * - Lane silent past its time-out in a frame
     - Partial frame discarded, time-out counted, pending TIMEOUT code, hunt.
   * - Trailers less than 26 cycles apart
     - Cadence error counted, frame used.
   * - Lane frame number not previous + 1
     - ``lane_seq`` set, sequence error counted, frame used if it carries the sector number.
   * - Lane completes more than 8 cycles before the reference
     - SKEWED, zero data.
   * - Lane still inside its frame at the close
     - LATE, zero data, its frame discarded when it completes.
   * - Lane frame number differs from the sector number
     - MISALIGNED, zero data.
   * - Good header while two completions are held
     - New frame dropped, overrun counted, pending OVERRUN code, hunt.
   * - No good lane and no expected number
     - No release, FRAMES_DISCARDED counted.
   * - Sector number jumps forward
     - Input-loss gap record ahead of the status record.
   * - Sector number goes backward or repeats
     - ``restart`` set, no gap.
   * - More than 8 region segments in a region, more than 16 matches
     - First kept, overflow flag set, counts saturate.
   * - Road or coefficient single-bit error
     - Corrected, counted, frame summary bit, no record changes.
   * - Road double-bit error in a read entry
     - Entry ignored, ``road_ded`` set.
   * - Coefficient double-bit error
     - Track codes zero, ``coef_error`` set, ``coef_ded`` set.
   * - Refinement table single-bit error read by a track
     - Corrected, ``POLAR_SEC`` counted, summary bit 15, no record changes.
   * - Refinement table double-bit error read by a track
     - Track codes zero, ``coef_error`` set, ``polar_ded`` set in the trailer, ``POLAR_DED`` counted,
       summary bit 16.
   * - Scrub finds an error
     - Single-bit written back. Both counted and logged, no frame flagged.
   * - FIFO or spy double-bit error
     - Beat sent with TUSER ``ecc_error`` (spy word read as is), counted, logged.
   * - Output FIFO full
     - Frame dropped whole, gap record as described.
   * - AXI-Lite unmapped address, partial strobes, read-only target, out-of-range field, bank not writable
     - SLVERR, no effect. Unmapped reads return zero.
   * - Share beat with a wrong marker or edge where a header is expected, a missing beat, a wrong CRC
     - Packet discarded, BAD counted, the port expects a header from the next cycle.
   * - Good share packet for one of the last two frames whose deadline passed
     - Discarded, LATE counted.
   * - Good share packet with both buffers full, or with the number of a stored packet
     - Replaces the earlier arrival (or the packet with that number), REPLACED counted. In the cycle of a
       deadline that uses a stored packet it takes that packet's buffer instead, and nothing is counted.
   * - Good share packet in the cycle of its own frame's deadline
     - Used at once, not stored, nothing evicted.
   * - No packet for a frame at the deadline of an enabled edge
     - Halo not present, MISSING counted, cause bad or missing in the summary, interrupt cause 11.
   * - Packet whose lane-OK bits are not all set
     - Halo used, not complete, cause degraded, interrupt cause 11.
   * - Cluster frame with a CRC error, a framing error or a time-out in RECEIVE
     - Lane counter counted, receiver hunts. The first frame released at or after the decision gets cause
       bad when its clusters are absent.
   * - Good cluster frame for one of the last two frames whose cluster deadline passed
     - Discarded, CALO_LATE counted.
   * - Good cluster frame with all four buffers full, or with the number of a stored frame
     - Replaces the earliest arrival (or the frame with that number), CALO_REPLACED counted.
   * - No cluster frame at the deadline of a frame with ``CALO_CTRL.EN`` set
     - Clusters absent, no match, CALO_ABSENT counted, summary cause missing or bad, interrupt cause 12.
