Architecture guide
==================

Forsythia-TF is a frame-synchronous pipeline. The lane receivers fill per-lane frame buffers, the aligner
closes a sector frame when its lanes are in, and every unit after the aligner works on that frame on a fixed
schedule. The record formatter places every frame packet so that its last beat leaves a fixed time after the
frame's anchor, so the latency never depends on the data. What is visible at the ports is specified in the
interface specification. This guide describes the units, what passes between them and the schedule.

.. code-block:: text

   lanes x6 -> lane_rx x6 -> aligner -> hit_window -> wire_mask -> noise_filter -> seg_finder x6
     -> suppressor x6 -> region_pairer x3 -> compactor -> road_linker -> track_fitter -> polar_refine
     -> calo_match (beside the formatter) -> record_fmt -> out_fifo -> AXI4-Stream
                   aligner entry lists -> drift_refine (beside the linker) -> corrections to the fitter
   cluster lane -> calo_rx (buffers, deadline copy at the halo deadline) -> calo_match and spy
   AXI-Lite -> regs (config bus, counters, swaps, interrupt) + err_mgr (log, scrubber) + spy

Lane frames may carry time beats with drift-time entries. The aligner hands each released frame's entry
lists to the refinement unit, which gives every kept region segment's two superlayer segments a correction
in 1/16 cell while the linker reads its roads. The fitter reads those corrections beside each track's class
row, and the linker holds a frame's first match until the frame's corrections are complete.

The polar-angle refinement sits between the fitter and the formatter. It passes every track and every
fitter done exactly ``POLAR_DELAY`` cycles later, with the refined polar code and the frame's refinement
flags. The formatter takes its track beats and the trailer flags from ``fsy_polar_refine`` and its launch
time and track count from the fitter, so the polar refinement runs while the status beats leave.

The cluster lane has a receiver of its own that keeps good cluster frames in four buffers. At each frame's
halo deadline it copies the frame's clusters, qualified under the frame's ``E_MIN``, to the matching unit,
which keeps them by slot. The matching unit takes every refined track and every refinement done and gives the
frame's matches with its done ``CALO_DELAY`` cycles later, in time for the match beat, which takes the place in
the packet where the trailer used to be formed.

Frame flow
----------

Every unit after the aligner receives a one-cycle ``start_i`` strobe with a ``frame_ctl_t`` (context slot,
banks and the snapshot of every datapath register) and inputs that stay valid for at least 24 cycles. It
answers with a ``done_o`` strobe and its ``ctl_o`` and holds its outputs until its next ``done_o``. No unit
backpressures. The initiation interval of every unit is at most 24 cycles, the aligner's release floor.

Each frame takes the next of eight context slots at release (the release count modulo 8). A frame is released
no earlier than its anchor, and its last record beat leaves the block L cycles after the anchor, so it holds
its slot for at most L = 157 cycles and a few cycles of internal strobe delay. Eight releases take at least
8 x 24 = 192 cycles, so a slot is never reused while its frame is in flight. The record formatter keeps the frame information, the unit flags and the tracks by slot.

A free-running 16-bit cycle counter ``now`` stamps completions. A completion's stamp is the value of ``now``
in the cycle after its trailer is sampled at the port, when the trailer sits in the receiver's input register.
Without a floor wait the aligner releases a frame 8 cycles after the anchor trailer is at the port, the hit
window hands it to the wire mask one cycle later, and the wire mask and the noise filter each take one more
cycle. The formatter computes the output
time of a frame from its anchor stamp.

Units and ports
---------------

All modules have ``clk_i`` and ``rst_ni``. Types are from ``fsy_pkg``.

Lane receiver (``fsy_lane_rx``, six instances, parameter ``LANE``)

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``valid_i``, ``data_i``
     - 1, 64
     - Lane input, registered inside
   * - ``now_i``
     - ``TIME_W``
     - Cycle counter
   * - ``timeout_i``
     - 6
     - ``LANE_TIMEOUT`` register
   * - ``buffer_taken_i``
     - 3
     - Pulse per frame buffer: a window has taken its completion
   * - ``buffer_free_i``
     - 3
     - Pulse per frame buffer: the aligner has released or discarded it
   * - ``time_enable_i``
     - 1
     - ``DRIFT_CTRL.TIME_EN``, taken with each header
   * - ``write_o``
     - ``lane_write_t``
     - Hit or time beat write into the aligner's lane buffer (time beat j at beat HB + j)
   * - ``event_o``
     - ``lane_event_t``
     - Completion (``LANE_EV_DONE`` with ``crc_ok``, buffer, time beats T, frame number, sequence and
       cadence flags, stamp) or abort (``LANE_EV_ABORT`` with cause CRC for a framing error, TIMEOUT in RECEIVE, OVERRUN)
   * - ``state_o``
     - ``lane_state_t``
     - ``locked`` (RECEIVE or IDLE), ``in_frame``, buffers in use

The receiver owns the allocation of its three buffers. A frame takes a free buffer at its first hit beat, and
the buffer is in use until ``buffer_free_i`` frees it. A good header is an overrun when two buffers hold
completions that no window has taken, so the third buffer can keep a taken frame until its release. The
receiver learns of a take two cycles after the close, so every good header starts a frame, and a header that
finds two completions waiting is judged two cycles later, when every take and late discard made before it
has arrived. If both completions still wait, the frame is dropped, the overrun is counted, its buffer is
freed and the lane hunts.

A receiver takes T from a good header while ``time_enable_i`` is set, checks it against its complement, writes
the time beats after the hit beats and hands T over with the completion. The stamp of a completion is
``now_i`` in the cycle the trailer is evaluated, so all stamps carry the same offset from the port cycle.

The buffer is taken at the first hit beat because a header that the judgement accepts can find all three
buffers in use. That happens when the lane holds one completion, a window took another at a hand-over in the
cycle before the header, and the frame before that window was released 5 cycles before that hand-over. The
released frame's buffer is freed one cycle after the header, in time for the first hit beat. In general, by
the first hit beat every late completion before the header and every frame that left the decision 6 or more
cycles before the header has been freed. Since a hand-over comes at least 5 cycles after the previous frame
left, only the frame of the last hand-over before the header can still hold a buffer besides the completions
held at the header, of which an accepted header finds at most one. A frame whose first hit beat finds no free
buffer is therefore one that its judgement refuses, and its beats are not written.

Aligner (``fsy_aligner``)

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``now_i``
     - ``TIME_W``
     - Cycle counter
   * - ``lane_write_i``, ``lane_event_i``, ``lane_state_i``
     - arrays of 6
     - From the receivers
   * - ``buffer_taken_o``, ``buffer_free_o``
     - 6 x 3, 6 x 3
     - To the receivers
   * - ``cfg_i``
     - ``cfg_t``
     - Live register values, snapshotted at the close
   * - ``table_bank_i``, ``mask_bank_i``
     - 1, 1
     - Banks that a frame released now uses
   * - ``calo_cfg_i``, ``calo_cfg_o``
     - ``calo_cfg_t``
     - ``CALO_CTRL`` in, and the frame's snapshot of it out with ``release_o``. It takes the path of
       ``cfg_i`` (the delay to the close and the queued window) but stays out of ``frame_ctl_t``, so that
       no unit other than the cluster receiver sees it
   * - ``close_o``
     - 1
     - Pulse one cycle after each window's close, at which the spy takes the commands for that frame
   * - ``handover_o``
     - 1
     - Pulse one cycle after each window's hand-over to the decision. The hand-over is the close, or the
       cycle after the previous release for a window that closed while the previous frame was still in
       flight (a queued window)
   * - ``release_o``, ``ctl_o``, ``info_o``
     - 1, ``frame_ctl_t``, ``frame_info_t``
     - Release strobe with the frame's control and information
   * - ``raw_o``
     - 6 x ``sl_plane_t``
     - Raw frame register, zero-filled, held from release to the next release
   * - ``entries_o``
     - 6 x ``entry_list_t``
     - Entry register beside the raw frame register, places from 4T up and lanes not OK zero
   * - ``late_o``, ``skewed_o``, ``misaligned_o``, ``discarded_o``
     - 6, 6, 6, 1
     - Counter pulses (a late pulse also for every late completion discarded)

Hit window (``fsy_hit_window``)

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``release_i``, ``ctl_i``, ``info_i``
     - 1, ``frame_ctl_t``, ``frame_info_t``
     - The aligner's release
   * - ``raw_i``
     - 6 x ``sl_plane_t``
     - The aligner's raw frame register
   * - ``discarded_i``
     - 1
     - The aligner's ``discarded_o``, a window that released nothing
   * - ``start_o``, ``ctl_o``
     - 1, ``frame_ctl_t``
     - Start of the wire mask, one cycle after ``release_i``, with ``union_formed`` set when the union was formed
   * - ``raw_o``
     - 6 x ``sl_plane_t``
     - The union, or F's own raw planes, held until the next ``start_o``
   * - ``lane_ok_o``
     - 6
     - Bit s set when lane s was OK in F and, with a union, also in F-1. Held with ``raw_o``
   * - ``union_o``, ``miss_o``
     - 1, 1
     - Counter pulses with ``start_o``: a union formed, or two-frame mode without a union

The unit holds the kept frame in flops: the raw planes of the last released frame (6 x 6 x W bits), its
frame number plus one, its six lane-OK bits and a valid flag. The planes, number and lane bits are loaded at
every release, whatever the mode. The valid flag is set by a release and cleared by reset and by
``discarded_i``. At a release the union is formed when the frame's snapshot has ``TWO_FRAME_EN`` set, the
flag is set and the frame's number equals the stored number, and ``raw_o`` then takes the OR of ``raw_i``
and the kept planes. The spy copies its raw hit rows from ``raw_o``, so its copy starts one cycle after the
release. The send unit keeps ``lane_ok_o`` by slot for the share header. The union flag travels in
``frame_ctl_t`` to the formatter, which takes it with the suppressors' done for status beat 1 bit 63.

The assertion ``UnionAfterPreviousRelease`` checks the union flag of every release against registers that
only the assertions read: the number of the last release, whether a release came since reset and whether a
discard came since. A kept frame loaded wrongly therefore fails it, whether it forms a union that the rule
does not allow or misses one.

Wire mask (``fsy_wire_mask``) and noise filter (``fsy_noise_filter``)

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``start_i``, ``ctl_i``
     - 1, ``frame_ctl_t``
     - Hit window start (mask) or mask done (filter)
   * - ``raw_i`` (mask), ``hits_i`` and ``dead_i`` (filter)
     - 6 x ``sl_plane_t``
     - Frame planes
   * - ``cfg_req_i``, ``cfg_rsp_o`` (mask only)
     - ``cfg_req_t``, ``cfg_rsp_t``
     - Mask window
   * - ``done_o``, ``ctl_o``, ``hits_o``, ``dead_o``
     - 1, ``frame_ctl_t``, 6 x ``sl_plane_t`` each
     - Registered result, held until the next ``done_o``

The mask holds its four 9,216-bit banks in flops. Each stage is one register stage.

Shift table (``fsy_shift_table``)

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``cfg_req_i``, ``cfg_rsp_o``
     - ``cfg_req_t``, ``cfg_rsp_t``
     - Shift table window
   * - ``table_o``
     - 2 x ``shift_table_t``
     - Both banks, registered. Reset loads ``default_shift_table()`` into both
   * - ``nominal_o``, ``distance_o``
     - 2 x ``nominal_table_t``, 2 x ``distance_table_t``
     - Nominal crossings and distance tables of both banks, registered. Reset loads
       ``fsy_drift_pkg::default_nominal_table()`` and ``fsy_drift_pkg::DISTANCE_DEFAULT`` into both

Segment finder (``fsy_seg_finder``, six instances) and suppressor (``fsy_suppressor``, six instances,
parameter ``SUPERLAYER``)

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``start_i``, ``ctl_i``, ``hits_i``, ``dead_i``, ``table_i`` (finder)
     - 1, ``frame_ctl_t``, ``sl_plane_t``, ``sl_plane_t``, 2 x ``shift_table_t``
     - Filter done and one superlayer's planes. The finder loads its own frame register at start
   * - ``pattern_valid_o``, ``pattern_index_o``, ``pattern_last_o``, ``pattern_o``, ``ctl_o`` (finder)
     - 1, ``SLOPE_W``, 1, W x ``pattern_cell_t``, ``frame_ctl_t``
     - One pattern per cycle, S cycles per frame
   * - The same names with ``_i`` (suppressor)
     -
     - From its finder
   * - ``done_o``, ``ctl_o``, ``seg_o``, ``count_o`` (suppressor)
     - 1, ``frame_ctl_t``, W x ``seg_cell_t``, 7
     - Superlayer segments (``valid`` set for survivors) and their saturating count

Region pairer (``fsy_region_pairer``, three instances, parameter ``REGION``) and compactor
(``fsy_compactor``)

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``start_i``, ``ctl_i``, ``axial_i``, ``stereo_i`` (pairer)
     - 1, ``frame_ctl_t``, W x ``seg_cell_t`` each
     - Suppressor done and the two superlayers
   * - ``done_o``, ``ctl_o``, ``rseg_o`` (pairer)
     - 1, ``frame_ctl_t``, W x ``rseg_cell_t``
     - Best pair per axial cell
   * - ``start_i``, ``ctl_i``, ``rseg_i`` (compactor)
     - 1, ``frame_ctl_t``, 3 x W x ``rseg_cell_t``
     - Pairer done
   * - ``done_o``, ``ctl_o``, ``list_o``, ``flags_o`` (compactor)
     - 1, ``frame_ctl_t``, 3 x ``rseg_list_t``, ``region_flags_t``
     - Kept segments in ascending wire order, counts and overflow

The pairer compares the axial and stereo slope ranges widened by the frame's slope tolerance. The
tolerance resets to 7, because a stereo image lies a fraction of a wire off its axial image and the two
superlayers often pick patterns several indexes apart. In the small build this value accepts every pair of
slopes, so only a lower ``SLOPE_TOL`` makes the comparison reject a pair there. The widened upper bounds of
both superlayers are formed once and registered at ``start_i``, when the suppressors already hold their
segments, so the tolerance's fan-out to every cell stays out of the offset compares. The assertion
``WideRangeStale`` fails if a held bound no longer matches its input during the offset phases.

The compactor gives ``done_o`` four cycles after ``start_i`` (``COMPACT_STEPS``). In the first cycle it
marks each occupied position as new or old. With ``union_formed`` set, a segment is old when its region's
entry in ``list_o`` holds a valid segment within ``pos_tol`` positions and ``phi_tol`` phi offsets of it.
That register still holds the previous frame's kept list, because the frame's own done is what rewrites it.
Each list entry is decoded into a position window and a phi window widened by the tolerances, so a position
only looks up its phi in eight windows and needs no subtraction. The second cycle counts the new and the old
marks below each position within groups of 16, the marks below each group (its base) and the marks of each
kind. The bases and the kind totals saturate at 15, the largest region count. They are summed on four bits
with a flag for 16 or more, so no carry runs past the fourth bit, and a full group is taken from its marks
rather than from its last prefix count. The third cycle adds the group bases to give each segment its rank
among the segments of its kind, saturated at 8. A new segment is kept when its rank is below 8. An old one
is kept when its rank is below the room that the new segments leave, which is 8 minus their number, or 0
when there are 8 or more. A kept segment's slot is its rank among the new segments plus its rank among the
old ones, the latter clipped to the room, so the list stays in ascending position with no second pass. The
fourth cycle routes every kept segment to its slot, reading ``rseg_i`` again, which the pairer holds for 24
cycles. The assertion ``ListChangedBeforeSelect`` fails if ``rseg_i`` changes between the first cycle and
the fourth. Without a union every segment is new and the list is the one of release 1.2.

Drift-time refinement (``fsy_drift_refine``)

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``release_i``, ``release_ctl_i``, ``entries_i``
     - 1, ``frame_ctl_t``, 6 x ``entry_list_t``
     - Release strobe and the aligner's entry register, which is valid from the release cycle to the
       next release
   * - ``list_done_i``, ``list_ctl_i``, ``list_i``
     - 1, ``frame_ctl_t``, 3 x ``rseg_list_t``
     - Compactor done and the kept region segments
   * - ``shift_i``, ``nominal_i``, ``distance_i``
     - 2 x each table type
     - Both banks of the shift table store, read at the frame's ``mask_bank``
   * - ``done_o``, ``ctl_o``
     - 1, ``frame_ctl_t``
     - Every frame, once all its corrections can be read
   * - ``corr_read_i``, ``corr_slot_i``, ``corr_index_i``
     - 1, 3, 3 x 3
     - Correction read of one slot, with one region-segment index per region
   * - ``corr_o``
     - 3 x ``rseg_corr_t``
     - Corrections of that read (axial in 0, stereo in 1) in the next cycle, held until the next read

At release the unit copies the six entry lists into the next of its entry-list sets. At the compactor's done
it issues index i of all three regions in cycle i (0 to 7, cycle 0 is the cycle of ``list_done_i``), and
each index passes five stages, one cycle each:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work on both superlayer segments of each region segment
   * - Select
     - Picks the list entry, forms the stereo cell ``wa + p - 8`` and reads both shift patterns
   * - Hit wires
     - Adds the six offsets. A layer takes part only when its hit bit is set and its wire lies in the
       layer
   * - Lookup
     - Compares each hit wire and layer with the 24 places of the superlayer's list in every set, finds
       the lowest match of each set and keeps the time bin of the frame's set
   * - Reference
     - Picks the first timed layer in the order 2, 3, 1, 4, 0, 5 and reads ``N[k][l]``, ``N[k][0]`` and
       ``Dist[t]``
   * - Correction
     - Forms ``c = N[k][0] + s Dist[t] - N[k][l]``, or zero when no layer is timed or ``refine_on`` is clear,
       and writes it into the table at the end of the cycle

Index 7 is written at the end of cycle 11 and ``done_o`` is high in cycle 12, so a read in the cycle of
``done_o`` already returns the frame's last corrections. The road linker holds a frame's matches until this
strobe, and the register block completes a pending ``MASK_SWAP`` on it with ``ctl_o.mask_bank``. Every index from 0 to 7 is written in every frame,
also with ``refine_on`` clear or an empty list, so an index past the end of a list reads as zero and not
refined.

The frame's set is read for the last time in cycle 9. Release to ``list_done_i`` takes one finder cycle per
pattern plus 18 (the hit window and the compactor's old-segment stage included), which is 34 cycles in the
large build and 26 in the small build. A set is therefore in use for R = 43 cycles after its release (35 in
the small build), and the unit keeps ceil((R + 1) / 24) = 2 sets. A set is written again two releases later,
at least 48 cycles after, so you can lengthen the path up to the compactor by 4 more cycles before a third set
is needed. The assertion
``SetOverwritten`` fails if it grows further, and ``ListOnSchedule`` fails in any frame whose
``list_done_i`` does not come exactly the sizing delay after its release, whatever the release spacing.

The correction table holds 8 slots x 3 regions x 8 indexes of ``rseg_corr_t`` in flops (2,688 bits). It is
indexed by slot, because a frame's last tracks may still read it after the next frame has been refined.

Road linker (``fsy_road_linker``) and track fitter (``fsy_track_fitter``)

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``start_i``, ``ctl_i``, ``list_i`` (linker)
     - 1, ``frame_ctl_t``, 3 x ``rseg_list_t``
     - Compactor done
   * - ``refine_done_i``, ``refine_ctl_i`` (linker)
     - 1, ``frame_ctl_t``
     - Refinement done, one pulse per frame, at most 13 cycles after the compactor's done. The
       frame's first match waits for it
   * - ``halo_valid_i``, ``halo_ctl_i``, ``halo_i`` (linker)
     - 1, ``frame_ctl_t``, ``halo_pair_t``
     - The frame's lower and upper halo, exactly ``HALO_DELAY`` = 14 cycles after the compactor's
       done, held until the next ``halo_valid_i``. The frame's seen stage and first window test are
       in this cycle
   * - ``match_valid_o``, ``match_o``, ``match_index_o`` (linker)
     - 1, ``match_t``, 4
     - Matches in order, at most one per cycle, each with the list indexes of its inner, middle and
       outer region segments and a halo mark per region. A halo segment's list index is zero
   * - ``done_o``, ``ctl_o``, ``flags_o`` (linker)
     - 1, ``frame_ctl_t``, ``link_flags_t``
     - With the last match of the frame, or after it when the last match left earlier, every frame
       (tracking off gives zero matches)
   * - ``repeat_count_o`` (linker)
     - 4
     - Repeats found in one inner row (0 to 8), in the row's slot cycle, for the sector counter
       ``REPEATS``
   * - ``match_*_i``, ``link_done_i``, ``link_ctl_i`` (fitter)
     -
     - From the linker
   * - ``corr_read_o``, ``corr_slot_o``, ``corr_index_o`` (fitter)
     - 1, 3, 3 x 3
     - Correction read with the class row, by frame slot and region-segment index per region
   * - ``corr_i`` (fitter)
     - 3 x ``rseg_corr_t``
     - Corrections of the three region segments, axial in 0 and stereo in 1, in the cycle after
       the read
   * - ``track_valid_o``, ``track_index_o``, ``track_o``, ``track_ctl_o`` (fitter)
     - 1, 4, ``track_t``, ``frame_ctl_t``
     - Fitted tracks
   * - ``done_o``, ``ctl_o``, ``flags_o`` (fitter)
     - 1, ``frame_ctl_t``, ``fit_flags_t``
     - After the last track of the frame, every frame
   * - ``cfg_req_i``, ``cfg_rsp_o``
     - ``cfg_req_t``, ``cfg_rsp_t``
     - Road window with the window mode words of both banks (linker), or coefficient window (fitter)
   * - ``scrub_req_i``, ``scrub_ready_o``, ``scrub_rsp_o``
     - ``scrub_req_t``, 1, ``scrub_rsp_t``
     - One scrub read-modify-write of one word
   * - ``init_done_o``
     - 1
     - Store initialized
   * - ``sec_count_o``, ``ded_count_o``
     - 4, 4
     - Pipeline-read error counts in this cycle

The linker keeps the used marks of the last frame in ``fsy_link_marks``. A middle or outer window has 24
candidates (lower band, kept list, upper band) and the inner region has the 8 kept segments, so a frame's
marks are 56 used bits. Beside them the unit holds the positions and phi offsets of that frame's kept
segments and the phi offsets of its band fields. A band field needs no stored position, because its band
index gives it.

The seen stage is the cycle of ``halo_valid_i``. It compares each of F's 56 candidates with every marked
candidate of F-1 in the same region, using F's ``union_formed``, ``pos_tol`` and ``phi_tol``, and registers
the 56 seen bits. In the same cycle it stores F's positions and phi offsets and clears the used bits. The
slot stage then sets the used bits of every match that keeps a track place or is a repeat. F-1's last slot
row comes 23 cycles after its start and F's seen stage 14 cycles after F's start, which is at least 24
cycles after F-1's, so the marks are complete 15 cycles before they are read. The assertion
``MarksBeforeSeen`` fails if a select or slot row of an older frame is still in flight at
``halo_valid_i``.

In the select stage, each window's hits are masked to the candidates on the inner segment's side (the seen
ones for a seen inner segment, the others otherwise), and the lowest remaining hit is picked, or the lowest
hit when the mask leaves none. The wire and phi offsets of every candidate from the inner segment are
formed beside the picks, which then only choose among them. A match is a repeat when its inner segment is
seen and both of its windows hold a seen candidate, because the pick is then seen as well. Repeats are left
out of the rank, so they take no track place and count toward neither the cap nor the overflow. With
``union_formed`` clear every seen bit is zero, the mask passes every hit, and the linker gives the same
outputs in the same cycles as before.

The seen stage runs beside the frame's first window test and adds no cycle, since the select stage with the
pick rule meets 480 MHz in synthesis. Counted from the halo, the linker takes as many cycles as before. Counted
from the compactor's done, which now comes one cycle later, it takes one cycle less.

The fitter forms the three codes of the interface specification (Track fitter) in four stages after the
coefficient store's read, so a match takes 8 cycles to its track. While the class row is still in the store
pipeline, the offsets are formed and recoded into seven radix-4 Booth digits, which are registered in place
of the offsets. The stages are:

.. list-table::
   :header-rows: 1

   * - Stage
     - Registers
     - Work
   * - Multiply
     - ``product_q``
     - The seven digit rows of each product, its row of negation bits and, for the first product, the base
       with its rounding half are reduced by 3:2 compressors to a sum word and a carry word
   * - Sum
     - ``total_q``
     - The twelve words of each code and a constant bias are reduced to one sum word and one carry word
   * - Low add
     - ``low_q``, ``high_q``
     - The low 17 bits of the two words are added, and their high 16 bits are carried beside the result
   * - High add
     - ``acc_q``
     - The high halves are added with the carry out of the low half

A row holds its sign bit inverted in place of a sign extension, so no row carries copies of its sign into the
compressors, and the sum stage subtracts the constant that the inverted bits add. No stage holds a carry chain
longer than 17 bits. Products taken in 4-bit pieces of the offset, each piece with a carry chain of its own, left
the fitter less than 100 ps of slack at 480 MHz. The assertions ``DigitsGiveOffsets``, ``ProductWords`` and
``SumsFollow`` compare the digits, each product's two words and each code's sum with values formed directly
from the offsets and coefficients.
Synthesized alone at the slow corner (``make synth SYNTH_TOP=fsy_track_fitter``, the same on both builds),
the fitter's own stages keep at least 788.2 ps of slack, on the path from the corrections to the digits,
where the 4-bit pieces kept 80.2 ps.

Polar-angle refinement (``fsy_polar_refine``)

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``track_valid_i``, ``track_index_i``, ``track_i``, ``track_ctl_i``, ``fit_done_i``, ``fit_ctl_i``
     -
     - From the fitter. The fitter's done may come in the cycle of the frame's last track
   * - ``track_valid_o``, ``track_index_o``, ``track_o``, ``track_ctl_o``
     - 1, 4, ``track_t``, ``frame_ctl_t``
     - Every track exactly ``POLAR_DELAY`` = 6 cycles after it entered, refined or unchanged
   * - ``done_o``, ``ctl_o``, ``flags_o``
     - 1, ``frame_ctl_t``, ``polar_flags_t``
     - Exactly ``POLAR_DELAY`` cycles after ``fit_done_i``, every frame, with the frame's table errors
   * - ``cfg_req_i``, ``cfg_rsp_o``
     - ``cfg_req_t``, ``cfg_rsp_t``
     - Refinement table and bin words of both banks (``CFG_POLAR``)
   * - ``scrub_req_i``, ``scrub_ready_o``, ``scrub_rsp_o``
     - ``scrub_req_t``, 1, ``scrub_rsp_t``
     - One scrub read-modify-write of one table word, RAM index 0, row ``{bank, polar bin, azimuth bin}``
   * - ``init_done_o``
     - 1
     - Table zeroed
   * - ``sec_o``, ``ded_o``
     - 1, 1
     - One pulse for each track's table word with a single-bit or double-bit error

Tracks and dones travel together down one token pipeline, so a frame's done leaves with or after its last
track, and a track whose frame has ``polar_on`` clear in its snapshot or which has ``coef_error`` set only
rides along. Each other track reads one table word. The stages count from the cycle a track enters:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - ``p - Bp`` and ``a - Ba`` against the bases of both banks, so that the frame's bank bit stays off
       the carry chains
   * - 1
     - The frame's bank's differences shifted by ``sp`` and ``sa``, clamped to the bins, the fraction
       aligned, and the read of row ``{bank, i, j}``, which the store grants in this cycle
   * - 2
     - The word leaves the RAM and is decoded (SECDED)
   * - 3
     - ``S`` times the aligned fraction in eight 2-bit pieces, and ``p + V``
   * - 4
     - The pieces summed into the products of the fraction's low and high bytes, ``sec_o`` and ``ded_o``
   * - 5
     - ``p + V`` added at bit 15, shifted down by 15 and saturated, or the codes zeroed on a double-bit
       error, into the output registers

The fraction ``f`` is placed in the top ``sa`` bits of a 15-bit field in stage 1, as ``f' = f 2^(15 - sa)``.
``(S f') >>> 15`` then equals ``(S f) >>> sa``, and adding ``p + V`` at bit 15 before the shift is exact, so no
variable shift follows the table word. The frame's flags gather at stage 5 and leave with the done.

The table sits in ``fsy_polar_store``, one ``fsy_sp_ram`` of 2,048 x 39 bits (the ``fakeram7_2048x39``
macro) at row ``{bank, polar bin, azimuth bin}``. The two bin words of each bank are registers beside it,
reset to zero and read or written by the bus in one cycle without the RAM. After reset the initializer
writes a zero codeword to every row, one a cycle, and then sets ``init_done_o``. Bus and scrub accesses wait
for it. One arbiter serves the RAM port: pipeline reads first, then a pending scrub write-back, then the bus,
then scrub reads. A pipeline read is always granted in its cycle, and a frame makes at most 16, so the bus
and the scrubber always progress. A scrub read-modify-write locks out the bus from its read to its
write-back. Bus and write-back words are encoded when they are registered, so the RAM's write port sees
finished codewords. A bus read of a table word returns the corrected data with no error response, bin word 1
keeps bits 7:0, and an address in the window that maps to nothing gets an error.

The unit counts each bank's frames between their first track or done in and their done out. The
assertions ``WriteBusyTable`` and ``WriteBusyBins`` fail on a bus write to a bank that such a frame reads.
The register block's bank rule keeps them silent, because it refuses writes to the active bank and, while a
swap is pending, to both, and the swap completes only at this unit's done.

Cluster receiver (``fsy_calo_rx``)

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``valid_i``, ``data_i``
     - 1, 64
     - The cluster lane
   * - ``timeout_i``
     - 6
     - ``LANE_TIMEOUT``
   * - ``release_i``, ``release_ctl_i``, ``release_calo_i``
     - 1, ``frame_ctl_t``, ``calo_cfg_t``
     - The aligner's release with the frame's ``CALO_CTRL`` snapshot, kept by slot
   * - ``deadline_i``, ``deadline_ctl_i``, ``deadline_frame_i``
     - 1, ``frame_ctl_t``, 32
     - The send unit's deadline strobe, one cycle after each frame's halo deadline, with or without sharing
   * - ``clusters_valid_o``, ``clusters_ctl_o``, ``clusters_o``
     - 1, ``frame_ctl_t``, ``calo_frame_t``
     - The deadline copy, 4 cycles after the deadline, held until the next one
   * - ``locked_o``
     - 1
     - RECEIVE or IDLE, for ``STATUS`` bit 14
   * - ``crc_o``, ``timeout_o``, ``seq_o``, ``cadence_o``, ``absent_o``, ``late_o``, ``replaced_o``
     - 1 each
     - Counter pulses

The receiver has the hit lanes' three states and checks the CRC with ``fsy_crc32_64``. It has no lane
buffers: the 16 cluster beats are staged by place, and a good trailer hands them with the frame number to the
buffer logic. An arrival and a bad decision show two cycles after their cycle at the port, and the send
unit's strobe, registered here, shows a deadline two cycles after its cycle, so the arrival rules and the
deadline meet in one cycle of this unit as they do in the specification.

Each of the four buffers holds a frame number, 16 clusters of 49 bits and a count of the deadlines it has
seen, and a small table keeps their order of arrival. In one cycle an arrival is tested against the last two
deadlines' numbers and the four buffers, the deadline's number against the four buffers, and the rules pick
the buffer to write and the buffers to free. The copy takes the arrival of that cycle or the matching buffer
and is qualified in the next cycle, 16 energy comparisons under the ``E_MIN`` of the frame's slot.

Bad decisions are delayed by 6 cycles and collected between release strobes, and each release keeps them in
a bit of its slot, because the aligner's release strobe follows the release by 8 cycles. The copy takes the
bit of the deadline's slot when the clusters are absent.

Four buffers keep a frame that completes 32 cycles before its anchor until a deadline after a release 40
cycles late (``t_anchor`` + 93, or + 85 in the small build) while no more than three other deadlines and
three other arrivals come in between. That holds while the anchors four frames apart lie more than 125
cycles apart (117 in the small build). At the nominal period of 32 cycles this leaves 3 cycles (11 in the
small build). Within the input contract a release waits at most 6 cycles, and the release floor and the
trailer spacing cover the wait alone. Outside it, a burst of frames 26 cycles apart that each wait near 40
cycles for their release can lose a cluster frame to the age rule or to a replacement.

Cluster matching (``fsy_calo_match``)

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``clusters_valid_i``, ``clusters_ctl_i``, ``clusters_i``
     - 1, ``frame_ctl_t``, ``calo_frame_t``
     - The deadline copy of one frame, written into the cluster register of ``clusters_ctl_i.slot``
   * - ``track_valid_i``, ``track_index_i``, ``track_i``, ``track_ctl_i``, ``done_i``, ``ctl_i``
     - 1, 4, ``track_t``, ``frame_ctl_t``, 1, ``frame_ctl_t``
     - Refined tracks and the refinement's done, every frame. The done may come in the cycle of the last
       track
   * - ``done_o``, ``ctl_o``, ``result_o``
     - 1, ``frame_ctl_t``, ``calo_result_t``
     - Exactly ``CALO_DELAY`` = 8 cycles after ``done_i``, with the frame's matches and cluster state
   * - ``matched_o``
     - 1
     - One pulse for each matched track, ``CALO_DELAY`` cycles after it entered
   * - ``cfg_req_i``, ``cfg_rsp_o``
     - ``cfg_req_t``, ``cfg_rsp_t``
     - Prediction table of both banks (``CFG_CALO``)

Each of the eight slots has a cluster register that keeps what the matching and the result need from the
copy: the qualify bits, the 16 polar and azimuth codes, present, cause, count, ``EN`` and ``MOM_SHIFT``. The
energies and ``E_MIN`` are not kept, because the qualify bits were formed under the frame's snapshot before
the copy. The register is read while its frame is in the unit and is written again only for the frame
released eight frames later.

Tracks and dones travel together down one token pipeline, and the tracks of a frame enter before its done
or with it, so one accumulator gathers the matched mask and indices of the frame in release order. A track
with ``coef_error`` set, or of a frame with ``EN`` clear or absent clusters, has no candidate cluster and
only rides along. The stages count from the cycle a track enters:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - ``|m|`` in 17 bits and the charge, and ``MOM_SHIFT`` of the frame's slot
   * - 1
     - ``min(15, |m| >> MOM_SHIFT)`` and the table row ``{bank, charge, bin}``
   * - 2
     - The prediction entry read into a register, and the slot's codes and candidate mask (the qualify bits
       when ``EN`` and present) selected into registers
   * - 3
     - ``|dp|`` and ``|da|`` of all 16 clusters
   * - 4
     - The windows tested and ``|dp| + |da|`` summed
   * - 5, 6
     - A tournament of 16 candidates, two levels a stage
   * - 7
     - The match placed in the frame's mask and indices, and at the done the frame's result formed, all zero
       when ``EN`` is clear, into the output registers

Stage 3 forms ``P - c = p + O - c`` without a separate prediction stage. The three terms ``p``, ``O`` and
``~c`` are reduced in carry-save form, and two adders resolve the pair, one with a carry-in of 1 for
``P - c`` and one without for ``P - c - 1``, which is the complement of ``c - P``. The sign of ``P - c``
selects between them, so the magnitude takes one adder's delay. All sums are exact, in 18 bits. A distance
of a cluster in the window is at most 131,070, so it is kept in 17 bits. In the tournament a candidate of
the upper half wins only with a smaller distance, so a tie keeps the lower index.

The table sits in ``fsy_predict_table``, 2 banks of 32 entries of ``predict_t`` in flip-flops reset to zero,
with row ``{bank, entry}``. A pipeline read is a register after a 64-way select. A bus access is taken
into a request register, performed in the next cycle, and answered in the cycle after that, two cycles after
the request was presented. Every address of the window maps to a word, so no access
gets an error. The unit marks each slot in use from its frame's first track or done in to its done out,
with the frame's bank. The assertion ``WriteBusyBank`` fails on a bus write to a bank that such a frame
reads. As for the refinement table, the register block's bank rule keeps it silent, since the table swap
completes at this unit's done.

Other assertions check that every track and done leaves after exactly its delay, that frames enter whole
and in release order with their tracks numbered from 0, that a slot's copy arrives before its frame's first
track or done and is never written while the frame is in the unit, that the copy's cause, qualify bits and
count agree, that a result with ``EN`` clear is zero, that an index is set only beside its matched bit and
only for places below the frame's track count, and that ``matched_o`` pulses once for each bit of the mask.
``POLAR_DELAY + CALO_DELAY`` must not pass ``MATCH_BUDGET``, which elaboration checks.

Record formatter (``fsy_record_fmt``) and output FIFO (``fsy_out_fifo``)

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``now_i``, ``release_i``, ``ctl_i``, ``info_i``
     - 
     - From the aligner
   * - ``seg_done_i``, ``seg_ctl_i``, ``seg_count_i``
     - 1, ``frame_ctl_t``, 6 x 7
     - From the suppressors
   * - ``region_done_i``, ``region_ctl_i``, ``region_flags_i``
     - 
     - From the compactor
   * - ``halo_valid_i``, ``halo_ctl_i``, ``halo_i`` (formatter)
     - 1, ``frame_ctl_t``, ``halo_pair_t``
     - From the receive ports. The complete bits and causes are kept by slot for status beat 1 and
       the summary
   * - ``link_done_i``, ``link_ctl_i``, ``link_flags_i``
     -
     - From the linker
   * - ``track_valid_i``, ``track_index_i``, ``track_i``, ``track_ctl_i``, ``fit_done_i``, ``fit_ctl_i``,
       ``fit_flags_i``
     -
     - From the fitter, for the track count and the launch time
   * - ``polar_track_valid_i``, ``polar_track_index_i``, ``polar_track_i``, ``polar_track_ctl_i``
     - 1, 4, ``track_t``, ``frame_ctl_t``
     - Refined tracks, written into the slot's track buffer by index
   * - ``polar_done_i``, ``polar_ctl_i``, ``polar_flags_i``
     - 1, ``frame_ctl_t``, ``polar_flags_t``
     - The refinement's done with the frame's flags, for the trailer and the summary
   * - ``calo_done_i``, ``calo_ctl_i``, ``calo_result_i``
     - 1, ``frame_ctl_t``, ``calo_result_t``
     - The matching's done with the frame's result, for the match beat, the trailer and the summary
   * - ``beat_valid_o``, ``beat_o`` (formatter)
     - 1, ``beat_t``
     - Packets into the FIFO, beats of a packet on consecutive cycles
   * - ``summary_valid_o``, ``summary_o``, ``summary_frame_o``, ``status_o``, ``summary_slot_o``
     - 1, ``summary_t``, 32, 2 x 64, 3
     - Per frame, with its trailer beat on ``beat_o``
   * - ``late_o``
     - 1
     - A frame missed its output time
   * - ``beat_valid_i``, ``beat_i`` (FIFO)
     -
     - From the formatter
   * - ``m_axis_*``
     -
     - AXI4-Stream master
   * - ``frames_o``, ``dropped_o``, ``merge_o``, ``sec_o``, ``ded_o``, ``ded_addr_o``, ``frame_sent_o``,
       ``track_sent_o``
     -
     - Occupancy and counter pulses

The formatter keeps each frame's context, tracks, refinement flags and matching result by slot. At the
fitter's done it sets the frame's launch time to the anchor stamp + 152 - total, where total counts the
packet's beats with its input-loss gap record, its match beat and its trailer, so that the trailer leaves
L = 157 cycles after the anchor. The launch time therefore stays where it was in the two releases before,
since L and the packet grew by one beat each time. A launch puts one beat a cycle on ``beat_o``: the gap
record, the two status beats, the track beats, the match beat and the trailer. The status beats come from the
slot's context, the track beats from the refined tracks, the match beat from the matching's cluster indexes
(zero with tracking off), and the trailer from the frame's snapshot (``polar_on``), the refinement's flags
(``polar_ded``, zero with tracking off) and the matching's result (enable, cluster state and count, and the
matched mask, zero with tracking off). The matching unit gives a result that is all zero when its enable is
clear, and the formatter asserts it (``CaloOffClear``). The summary is given with the trailer, when the
refinement's flags and the matching's cause are known. Its ``late`` bit and ``late_o`` are judged at the
launch.

The launch does not wait for the refinement or the matching, but it has a second bound. Refined tracks and
the refinement's done come ``POLAR_DELAY`` cycles after the fitter's, the matching's done comes
``CALO_DELAY`` cycles after the refinement's, beat i of a packet is formed i + 1 cycles after the launch, and
the fitter's last track can come with its done. A launch no earlier than the fitter's done + ``POLAR_DELAY``
+ ``CALO_DELAY`` + 2 - total therefore finds the matching's done one cycle before the match beat is formed.
The refinement alone would need its done + ``POLAR_DELAY`` + 3 - total, which is never later, so one bound
serves both. The assertions ``TrackRefined``, ``PolarBeforeTrailer`` and ``MatchBeforeMatchBeat`` check the
three reads, and ``CaloDoneFrame`` checks one matching done a frame, after the refinement's. The frame is
late when it launches after its anchor-based time, whichever bound held it.

The second bound lies after the first only when the fitter's done comes more than 152 - 2 - ``POLAR_DELAY``
- ``CALO_DELAY`` = 136 cycles after the anchor stamp (with ``POLAR_DELAY`` = 6 and ``CALO_DELAY`` = 8),
because total cancels in the difference. The tightest frame on time has 16 matches from the last two rows, an
input-loss gap record and its release 40 cycles after its anchor (see Schedule and latency budget). Its
21-beat packet launches 131 cycles after the anchor stamp, and its fitter's done comes two cycles before, 129
cycles after the stamp. No frame on time has its fitter's done later, since fewer matches or earlier rows end
the fit sooner. The second bound of that frame is 124 cycles after the stamp, so on-time frames never meet the
second bound, with 7 cycles to spare. The match beat of every frame on time is formed 151 cycles after the
stamp, so ``POLAR_DELAY`` + ``CALO_DELAY`` may be up to 21 without costing a cycle. The package's
``MATCH_BUDGET`` of 20 keeps one cycle of that, and the formatter refuses to elaborate when the two delays
exceed it. The small build's fitter is done 8 cycles earlier.

The FIFO's store holds 1,408 beats, 22 places a frame slot, so that 64 packets of 20 beats fit beside the 128
gap records. Its even and odd banks have 704 rows of 84 bits each, which ``fsy_sp_ram`` maps to three
256 x 256 macros per bank, as before. The FIFO's frame accounting does not depend on the packet length.

Config bus and scrub port
-------------------------

A config bus request (``cfg_req_t``) stays valid, unchanged, until the target answers with ``ready`` for one
cycle. The requester drops ``valid`` in the cycle after it sees ``ready``. Read data and ``error`` are valid with
``ready``. A table store takes no request until its initializer is done. A target answers ``error`` with zero
data for an index beyond its table in the build.

A scrub request (``scrub_req_t``) is taken in a cycle in which both ``valid`` and ``scrub_ready_o`` are high.
Each request gets exactly one ``scrub_rsp_t`` pulse carrying its RAM and row. A single-bit error is reported
when its write-back is granted. A request outside the store gets a clean response without a RAM access.
Stored table words are ``{check[6:0], data[31:0]}``.

Registers, error manager and spy
--------------------------------

``fsy_axil_slave`` keeps the write address, the write data and the read address in registers from their
handshakes until the response is taken, and its readies are the complements of those hold bits. It passes
each channel to ``fsy_regs`` on a path of its own, as a one-cycle request from a register whose payload stays
in the slave, so both decodes start at registers. ``fsy_regs`` decodes the two paths side by side. A write is
decoded in its request cycle and takes effect a cycle later, at the edge at which BVALID rises, because the
decode and the error log's slot logic do not fit one cycle together. A read is decoded in its request cycle
and selects its data two cycles later, straight into the slave's RDATA register, so that it sees every write
accepted with it or before it. A window access of either channel waits in a place of its own, and one
arbiter sends them to the config bus one at a time, in order of arrival and the write first on a tie, once
INIT_DONE is set (one ``cfg_req_t`` and ``cfg_rsp_t`` pair per target). A register access therefore never
waits for a window access. ``fsy_regs`` also holds the registers, counters, interrupt and swap control, and it
refuses writes to a bank that is not writable when the arbiter takes them, before they reach the target.
The window mode words of the road banks go to the road target, under the roads' rule for writable banks. The refinement table and its bin words go to the refinement unit
(``CFG_POLAR``) under the same rule, because they belong to the table bank pair, and so does the prediction
table, which goes to the matching unit (``CFG_CALO``). The table swap completes at the matching unit's done,
the last of the table readers, so a table write that waited for the swap never reaches a track of a frame on
the old bank. ``STATUS.INIT_DONE`` waits for the road, coefficient, refinement and spy
initializers. ``fsy_err_log`` keeps the 32-entry error log, ``fsy_scrubber`` walks the road, coefficient and
refinement table stores, and ``fsy_spy`` captures frames into its three RAMs and serves the spy windows. The
spy writes both halos of a captured frame at ``halo_valid_i`` as one row of its segment RAM, next to the
frame's status row, so the halo rows carry SECDED like every other spy word. The clusters of a captured
frame come from the deadline copy, which is strobed for one cycle and changes at the next deadline, so the
spy keeps them in a register (784 flip-flops, zero when the clusters are absent) and writes them after the
halo row as four rows of four cluster beats and a state row with the present bit. Assertions check that each
row written is the copy's and that every captured frame has all five rows written by its summary. The segment RAM has 32 rows a slot for them, 256 rows in
all, which still fits the two 256 x 256 macros that its 128 rows took.

The scrubber keeps a walk of its own for each store and sends a store its next read only after the last
result of that store has been logged. Results of several stores that arrive together go to the log and to
SCRUB_SEC and SCRUB_DED one a cycle, roads first, then coefficients, then the refinement table, so the log
never receives two scrub entries in one cycle.

The spy judges ``CTRL.SPY_ARM``, ``CTRL.SPY_REQUEST`` and SPY_TRIGGER at the aligner's ``close_o``, after
the same delay that the aligner gives the registers, and hands them to a frame at ``handover_o``. The next
release after a hand-over is always the frame handed over. For a queued window the commands of its close
are held in the spy until its hand-over, which comes after the previous frame's release.

The spy decides whether a captured frame freezes at the frame's summary, which comes with its trailer beat.
Until then the slot holds the frame's copies (hits, entries, segments, lists, halos, and the status row
written at the summary) and its capture, request, re-arm and trigger marks. An on-time frame's summary comes
L - 3 = 154 cycles after its anchor, so at most 154 cycles after its release. A late frame's comes at most 22
cycles after its fitter's done or 21 cycles after the previous frame's summary, which came at least 24
cycles before its release, so it is also within 154 cycles of the release. The slot's next release comes at
least 8 x 24 = 192 cycles after the frame's own, so no later frame reuses a slot before its frame is judged.
The assertions ``SlotJudged`` and ``SummaryReleased`` check this, and the formatter's ``ReleaseFree`` checks
that a slot is released again only after its trailer.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``close_i``
     - 1
     - Aligner ``close_o``. Commands answered before it reach the frame that closed
   * - ``handover_i``
     - 1
     - Aligner ``handover_o``. The commands of the latest close become due for the next release
   * - ``release_i``, ``release_ctl_i``
     - 1, ``frame_ctl_t``
     - Release strobe and slot of the frame that is captured

The counter file holds the hit lanes' counters, then the cluster lane's four, then the sector counters,
then the five share counters of each receive port. The cluster lane's counters take the indices of lane 6's
first four, so a lane counter's index is its word offset from the lane counter base, and lane 6's upper four
words read an index past the file, which reads zero. Every counter event passes the register block's event stage and the counter file's increment
stage before it counts.

Schedule and latency budget
---------------------------

Planned budget from the anchor trailer at the port:

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
   * - Lane input register, CRC, completion, window decision and release
     - 8
   * - Release wait reserve
     - up to 40
   * - Hit window, mask and filter
     - 3
   * - Finder, 16 patterns, 2-stage pipe
     - 18
   * - Suppressor
     - 3
   * - Pairer, 4 offsets per cycle
     - 6
   * - Compactor, old-segment test
     - 4
   * - Linker, halo wait, 8 reads, RAM, SECDED, seen stage beside the window tests, first of 16 matches
       from the last two rows
     - 25
   * - Fitter, 16 tracks, 8 cycles from a match to its track (carry-save products), done with the last
       track
     - 23
   * - Formatter and FIFO, up to 21 beats with the gap record, the match beat and the trailer
     - 26
   * - Total
     - 156 planned, L = 157

The formatter absorbs the difference: a frame whose data is ready early waits in its slot until its time.
The polar-angle refinement and the cluster matching have no row, because they run while the status and
track beats leave (see Record formatter).
The large build has one cycle to spare. A frame with 16 matches from its last two inner rows, an input-loss
gap record and its release 40 cycles after the anchor has its fitter done two cycles before the formatter
launches it, so a second cycle added between the compactor and the formatter would make such a frame late.
The small build, whose finder is 8 cycles shorter, has 9 cycles to spare.

Segment sharing
---------------

Two units carry the halo. ``fsy_share_tx`` keeps the frame number of every released frame and the lane-OK
bits of its hit window by slot, takes the middle and outer bands from the pairers' per-cell results at the pairers' done, and sends
one packet on each send port a fixed time later. It also times every frame's deadline and hands it to the two
receive ports. ``fsy_share_rx`` (two instances, parameter ``EDGE``) checks its port's beats and CRC, keeps
the two packet buffers and their deadline ages, and at each deadline copies the frame's packet into its halo
register. The linker, the formatter and the spy read the halo registers.

A packet judged in a deadline's cycle is placed with the deadline in one step. The buffer matches for the
deadline steer the placement, so a packet that finds both buffers full is written into the buffer that the
deadline frees, whose old content goes to the halo register at the same clock edge. A packet that the
deadline uses at once is copied to the halo register and written into no buffer.

Schedule, with C the cycle of the compactor's ``done_o`` for the frame (release + S + 18, so 34 cycles after
the release in the large build and 26 in the small build). The compactor's done comes ``COMPACT_STEPS`` = 4
cycles after the pairers' done, and the halo ``HALO_STEP`` = 18 cycles after it, which is ``HALO_DELAY`` =
14 cycles after C:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - C - 4
     - Pairers' done, bands and header fields formed
   * - C - 3, C - 2, C - 1
     - Header, band and last beat on both send ports (``SEND_LAST_STEP`` = 3)
   * - C + 11
     - Last receive cycle of a packet that the frame uses (K = ``SHARE_TOLERANCE`` = 12)
   * - C + 12
     - ``deadline_o`` of the send unit, registered in each receive port, where the packet judged in
       C + 13 (last beat in C + 11) is the last to take part
   * - C + 14
     - ``halo_valid_o`` of both receive ports with the frame's halos (``HALO_DELAY``)
   * - C + 14 on
     - The linker's seen stage (C + 14 only) and its window tests of the frame, one inner row a cycle, with
       the selects one cycle after each window test

.. list-table::
   :header-rows: 1

   * - Unit and port
     - Type
     - Description
   * - tx ``release_i``, ``release_ctl_i``, ``release_info_i``
     - 1, ``frame_ctl_t``, ``frame_info_t``
     - The aligner's release, for the frame number
   * - tx ``window_start_i``, ``window_ctl_i``, ``lane_ok_i``
     - 1, ``frame_ctl_t``, 6
     - The hit window's start and lane-OK bits, of which lanes 2 to 5 go into the header
   * - tx ``pair_done_i``, ``pair_ctl_i``, ``band_cells_i``
     - 1, ``frame_ctl_t``, ``band_cells_t``
     - The pairers' done, and valid and p of the middle and outer pairers' results in the 16 axial cells
       next to each edge
   * - tx ``lower_valid_o``, ``lower_data_o``, ``upper_valid_o``, ``upper_data_o``
     - 1, 64, 1, 64
     - Send ports
   * - tx ``deadline_o``, ``deadline_ctl_o``, ``deadline_frame_o``
     - 1, ``frame_ctl_t``, 32
     - A frame's deadline, to both receive ports
   * - rx ``valid_i``, ``data_i``
     - 1, 64
     - Receive port
   * - rx ``deadline_i``, ``deadline_ctl_i``, ``deadline_frame_i``
     - 1, ``frame_ctl_t``, 32
     - From the send unit
   * - rx ``halo_valid_o``, ``halo_ctl_o``, ``halo_o``
     - 1, ``frame_ctl_t``, ``halo_t``
     - The frame's halo of this edge at C + 14, held until the next ``halo_valid_o``
   * - rx ``events_o``
     - ``share_events_t``
     - Counter events

The linker takes both halos with ``halo_valid_i``. A frame's halo register is rewritten at the next frame's
deadline, at least 24 cycles later, and the linker reads it only in the window tests of the frame, which
end within 10 cycles of ``halo_valid_o``. The formatter keeps the complete bits and causes by slot, and the
spy captures the halos at ``halo_valid_o``.

At the top, the lower receive port's ``halo_valid_o`` and ``halo_ctl_o`` strobe both halos into the linker,
the formatter and the spy. Assertions at the top check that both ports strobe in the same cycle with the same
frame, that the halos come in release order, and that the send ports stay low and the receive ports raise
no halo or event while the block is in reset.

Memories
--------

All memories sit behind ``fsy_sp_ram``, which maps arrays over 4,096 bits to ASAP7 fakeram macros and
smaller ones to flops. Every macro-mapped store carries SECDED.

.. list-table::
   :header-rows: 1

   * - Store
     - Organization
   * - Roads
     - 8 RAMs (entry 0 to 7), row ``{bank, position, slope bin}``, 39 bits
   * - Coefficients
     - 11 RAMs, row ``{bank, class}``, 39 bits
   * - Output FIFO beats
     - Two single-port banks of 704 rows of 84 bits (even and odd beats, three 256 x 256 macros each), reads
       first, a one-beat write staging register
   * - Spy hits, spy segments and spy entries
     - Three RAMs, so the hit copy, the entry copy and the segment writes never share a port

Each store has one arbiter: pipeline reads first, then a pending scrub write-back, then bus accesses, then scrub
reads. A scrub read-modify-write is atomic against bus accesses to its store.
