Interface
=========

The decoder has one clock, one synchronous active-low reset, an AXI4-Stream slave for syndrome rounds, an AXI4-Stream master for records and an APB4 slave for registers. Everything here is seen at the ports of the build tops mq_decoder_mem and mq_decoder_lsx. The results carried by the streams are defined in :doc:`decoder`.

Ports
-----

================  =====  =====  ==========================================================
port              dir    width  meaning
================  =====  =====  ==========================================================
clk               in     1      clock, 533 MHz in the reference flow
rst_n             in     1      synchronous reset, active low
s_axis_tdata      in     64     ingress beat
s_axis_tvalid     in     1
s_axis_tready     out    1
s_axis_tlast      in     1      last beat of a round packet
m_axis_tdata      out    64     record beat
m_axis_tvalid     out    1
m_axis_tready     in     1
m_axis_tlast      out    1      last beat of a record
s_apb_psel        in     1
s_apb_penable     in     1
s_apb_pwrite      in     1
s_apb_paddr       in     12     byte address, bits 1:0 ignored
s_apb_pwdata      in     32
s_apb_pstrb       in     4
s_apb_pprot       in     3      ignored
s_apb_prdata      out    32
s_apb_pready      out    1
s_apb_pslverr     out    1
irq               out    1      level, high while an enabled interrupt status bit is set
================  =====  =====  ==========================================================

The two builds have the same ports. The mem build takes d up to 17 and the lsx build d up to 11. The lsx build decodes one patch like the mem build unless MERGE_CFG.TWO_PATCHES is set, and two patches with a strip between them when it is (:doc:`decoder`, lattice-surgery build).

Ingress stream
--------------

Every round arrives as one packet: a header beat followed by its payload beats, with TLAST on the last beat. Header beat fields:

=======  =========  ===============================================================
bits     field      meaning
=======  =========  ===============================================================
3:0      KIND       0 FIRST, 1 BULK, 2 FINAL, 3 MERGE, 4 SPLIT, 5 ABORT
7:4      reserved   ignored
23:8     ROUND      round number
63:24    reserved   ignored
=======  =========  ===============================================================

An experiment is one FIRST packet (round 0), BULK packets for rounds 1 to R - 1 and a FINAL packet with ROUND = R, where R is the ROUNDS register. FIRST, BULK, MERGE and SPLIT packets carry stabilizer payload, FINAL carries the data readout, and ABORT has no payload.

Stabilizer payload. Ancilla n (in the controller's order of :doc:`decoder`) has two bits in the concatenated payload: bit 2n is its measurement outcome and bit 2n + 1 its erasure flag. Bit k of the payload is bit k mod 64 of payload beat k / 64. A stabilizer packet has ceil((d * d - 1) / 32) payload beats, from 1 at d = 3 to 9 at d = 17. Unused bits are ignored.

Readout payload. Data qubit q (raster order) is bit q of the concatenated payload, with ceil(d * d / 64) beats, from 1 at d = 3 to 5 at d = 17. Each bit is the qubit's readout in the experiment's basis.

The ingress holds TREADY low at a header beat while either type's detection history is full, and at a FIRST header until every record of the previous experiment has been sent. It also holds TREADY low at a header of any kind in any cycle in which an APB write is in its access phase and in the cycle after it, so a configuration write always lands wholly before or wholly after the start of an experiment. Inside a packet TREADY may drop for any number of cycles.

MERGE and SPLIT are rejected with error BAD_KIND in the mem build and in one-patch mode.

Two-patch mode
~~~~~~~~~~~~~~

With MERGE_CFG.TWO_PATCHES set in the lsx build, an experiment covers patch A, the strip and patch B. It is a FIRST packet, then BULK packets, at most one MERGE packet at round t_m and one SPLIT packet at round t_s, and a FINAL packet with ROUND = R. MERGE and SPLIT take the place of the BULK packet of their round, and the rounds between them are BULK packets of the merged patch.

=====================================================================  ============================
header                                                                 outcome
=====================================================================  ============================
MERGE at 1 <= ROUND <= R - 2, while split and with no earlier merge    accepted, the merge starts
SPLIT while merged                                                     accepted, the merge ends
BULK while merged                                                      accepted, the merge goes on
FINAL while split                                                      accepted
MERGE or SPLIT with no experiment running                              NO_FIRST
MERGE or SPLIT out of order or at or above R                           BAD_ROUND
MERGE at ROUND = R - 1 (merge in the last round)                       BAD_MERGE
MERGE while merged, or after a split (second merge)                    BAD_MERGE
SPLIT while split                                                      BAD_MERGE
FINAL while merged                                                     BAD_MERGE
=====================================================================  ============================

A merge at round 0 cannot happen, because round 0 must be a FIRST packet. A merge in the last round is refused at its MERGE header, because no SPLIT could follow it. An experiment without a merge is two independent patches and sends no MERGED record.

The stabilizer payload of FIRST, BULK, MERGE and SPLIT packets has the same layout in split and merged rounds, with 2d^2 + d - 1 ancillas:

==================================  ===========================================================
ancilla n                           plaquette
==================================  ===========================================================
0 to d^2 - 2                        patch A, in the one-patch order
d^2 - 1 to 2d^2 - 3                 patch B, in the one-patch order of B's own coordinates
2d^2 - 2 to 2d^2 + d - 2            the seam M plaquettes, by row i from 0 to d
==================================  ===========================================================

The one-patch order here reads X as M and Z as O, so the ancilla numbers of a patch do not depend on the merge type. The seam O plaquettes keep their numbers in A and B in both modes. In split rounds the bits of the seam M ancillas are ignored. A stabilizer packet has ceil((2d^2 + d - 1) / 32) payload beats, from 1 at d = 3 to 8 at d = 11.

A SPLIT packet carries one more payload beat after them, the strip readout: bit r is the readout of strip qubit (r, d) in the basis of O. Its unused bits are ignored.

The FINAL payload holds the 2d^2 data qubits of the two patches, patch A in its raster order (bit r * d + c) followed by patch B in its own raster order (bit d^2 + r * d + c - d - 1), with ceil(2d^2 / 64) beats, from 1 at d = 3 to 4 at d = 11. Each bit is the readout in the experiment's basis.

Record stream
-------------

Every record is a header beat and zero or more payload beats, with TLAST on its last beat. Header beat fields:

=======  ===========  ===============================================================
bits     field        meaning
=======  ===========  ===============================================================
3:0      KIND         1 FRAME, 2 LOGICAL, 3 ABORT, 4 ERROR, 5 MERGED (lsx)
4        TYPE         FRAME: graph type (0 X, 1 Z). LOGICAL: basis (0 X, 1 Z). MERGED: the
                      measured type (0 X for XX, 1 Z for ZZ)
5        PATCH        LOGICAL in two-patch mode: 0 A, 1 B. Otherwise 0
7:6      reserved     0
23:8     ROUND        FRAME: committed round. LOGICAL: R. MERGED: t_m. ERROR: ROUND of the
                      offending header, or the first round of the failed window. ABORT: rounds
                      accepted
31:24    CODE         ERROR: error code (below). Otherwise 0
47:32    SEQ          experiment number, counted from 0 after reset, incremented at every
                      accepted FIRST header
48       OUTCOME      LOGICAL: logical outcome. MERGED: merged parity, RAW XOR CORR
49       RAW          LOGICAL: raw readout parity on the cut. MERGED: raw merged parity
50       CORR         LOGICAL: correction parity on the cut. MERGED: its correction parity
63:51    reserved     0
=======  ===========  ===============================================================

SEQ of the first experiment after rst_n is 0, and soft reset keeps the count. An experiment takes its number when its FIRST header is accepted, so a FIRST packet that then fails its length check uses one up. ERROR and ABORT records with no experiment running carry the number the next experiment will take. The TYPE bit of ERROR and ABORT records is always 0, also for a watchdog end of a Z job.

A FRAME record has ceil(d * d / 64) payload beats. Bit q of the payload is 1 when data qubit q was flipped in that round by that type's corrections (a Z flip for the X graph, an X flip for the Z graph). LOGICAL, MERGED, ABORT and ERROR records are a header beat only.

In two-patch mode a FRAME record has ceil((2d^2 + d) / 64) payload beats, from 1 at d = 3 to 4 at d = 11. Bits 0 to 2d^2 - 1 follow the FINAL payload's order, and bit 2d^2 + r is strip qubit (r, d). Two-patch mode has a LOGICAL record per patch, A first, and one MERGED record per merge. For example, a ZZ merge at round 5 of experiment 2 with RAW 1 and CORR 0 gives the MERGED header beat:

.. code-block:: text

   header beat  0x0003_0002_0000_0515   KIND 5, TYPE 1, ROUND 5, SEQ 2, OUTCOME 1, RAW 1

Records of one type come in round order. The logical record comes after every FRAME record of the basis type's earlier windows and before the FRAME records of its last window. The MERGED record comes after every FRAME record of the measured type's jobs before the one that commits round t_m, and before that job's FRAME records. In a job that sends several of them the order is MERGED, LOGICAL of A, LOGICAL of B, then the FRAME records. The interleaving of the two types' FRAME records is otherwise free, because a final readout may preempt the other type's job.

While the master has TVALID high it keeps TDATA and TLAST until TREADY. A record starts in the cycle in which its header beat is first presented on m_axis (TVALID high). A started record is never cut, and its beats follow up to TLAST.

Registers
---------

All registers are 32 bits wide. A read returns the register as it stood in the setup phase of the access. FRAME_DATA and WEIGHT_DATA follow their own rules below. Accesses complete without wait states, except accesses to WEIGHT_DATA. A WEIGHT_DATA access outside the initialization sweep completes within 16 wait states, also while a job grows or peels, because the weight table takes the access in a slot that the growth engine and the peeler leave free for it. A write with PSTRB other than 4'b1111, a write to a read-only register, an access to an address not in the table and every refused write below answer PSLVERR and change nothing. Reserved bits read 0 and are ignored by range checks.

==========  =================  ======  ============  ====================================================
address     name               access  reset         fields
==========  =================  ======  ============  ====================================================
0x000       ID                 RO      0x4D51_0100
0x004       BUILD              RO      build         7:0 D_MAX, 8 LSX
0x008       CTRL               RW      0             0 SOFT_RESET (write 1 to start, reads 1 until done),
                                                     1 CLEAR_COUNTERS (write 1, reads 0)
0x00C       STATUS             RO      see below     0 BUSY, 1 HIST_FULL, 2 BACKLOG_HIGH, 3 INIT_BUSY,
                                                     4 ABORTING, 5 SOFT_RESET_BUSY
0x010       IRQ_ENABLE         RW      0             3:0, one bit per IRQ_STATUS bit
0x014       IRQ_STATUS         W1C     0             0 BACKLOG, 1 DONE, 2 ERROR, 3 SOFT_RESET_DONE
0x020       DISTANCE           RW      3             5:0 d, odd, 3 to D_MAX
0x024       ROUNDS             RW      6             15:0 R, 1 to 65535
0x028       BASIS              RW      0             0 basis (0 X, 1 Z)
0x02C       BACKLOG_LIMIT      RW      3             5:0 limit, 1 to d
0x030       MERGE_CFG          RW      0             0 XX (0 ZZ, 1 XX), 1 TWO_PATCHES, lsx build only
0x034       WATCHDOG           RW      0x0004_0000   23:0 cycle limit per job, at least 1024
0x040       WEIGHT_ADDR        RW      0             4:0 b or s, 9:5 a or u, 11:10 kind,
                                                     13:12 class, 14 type
0x044       WEIGHT_DATA        RW      2             3:0 weight at WEIGHT_ADDR
0x048       FRAME_SELECT       RW      0             4:0 GROUP, data qubits 16 GROUP to 16 GROUP + 15
0x04C       FRAME_DATA         RO      0             15:0 X-graph flips, 31:16 Z-graph flips of the
                                                     16 data qubits of FRAME_SELECT.GROUP
0x080       CNT_ROUNDS         RO      0             rounds whose layers the ingress has written
                                                     (stabilizer and readout packets)
0x084       CNT_DEFECTS        RO      0             detection events written by the ingress
0x088       CNT_WINDOWS        RO      0             jobs completed, one per window and type, jobs
                                                     ended by the watchdog included
0x08C       MAX_WINDOW_CYCLES  RO      0             most cycles from a window becoming ready to its
                                                     second job ending
0x090       CNT_ERRORS         RO      0             malformed packets and watchdog ends
0x094       CNT_FALLBACK       RO      0             list overflows that used a slow path
0x098       CNT_ABORTS         RO      0             aborts, including those after an error
==========  =================  ======  ============  ====================================================

STATUS. BUSY is 1 from the FIRST header handshake until the experiment's last record has been sent and the engine has cleared its last job, or until an abort is complete. The clear takes at most one sweep of the work memories (a few thousand cycles). HIST_FULL is 1 while either history is full. BACKLOG_HIGH is 1 while the backlog is at or above BACKLOG_LIMIT. INIT_BUSY is 1 while the work memories and, after rst_n, the weight table are being initialized. ABORTING is 1 from an abort or error until the ingress waits for a new FIRST header. SOFT_RESET_BUSY mirrors CTRL.SOFT_RESET.

Configuration writes. DISTANCE, ROUNDS, BASIS, BACKLOG_LIMIT, MERGE_CFG, WATCHDOG, WEIGHT_ADDR and WEIGHT_DATA are refused while STATUS.BUSY is 1. A DISTANCE value that is even, below 3 or above D_MAX is refused, and so is one below the current BACKLOG_LIMIT. A ROUNDS value of 0 is refused. A BACKLOG_LIMIT of 0 or above the current d is refused. A WATCHDOG value below 1024 is refused. MERGE_CFG writes are refused in the mem build.

Weight table access. WEIGHT_ADDR names one entry: type (0 X, 1 Z), class (0 FIRST, 1 BULK, 2 FINAL), kind (0 SPACE, 1 TIME, 2 DIAG) and an index in the type's local frame. SPACE and DIAG entries are indexed by the data qubit (a, b), and TIME entries by the detector (u, s). A WEIGHT_ADDR write with class or kind 3, a or b at or above d, u above d, or s above (d - 3) / 2 is refused. In two-patch mode the ranges are those of the type's role in :doc:`decoder` (weights of the lattice-surgery build): for the measured type a below d, b up to 2d, u up to d and s below d, and for the other type a up to 2d, b below d, u up to 2d + 1 and s up to (d - 3) / 2. A WEIGHT_DATA write stores bits 3:0 at WEIGHT_ADDR and a read returns the stored weight. Every WEIGHT_DATA access checks WEIGHT_ADDR again against the current DISTANCE and MERGE_CFG with the same ranges, because either register may have changed since WEIGHT_ADDR was written. An access that is out of range answers PSLVERR, stores nothing and reads 0. For example, an entry with b = 20 written at d = 11 for the measured type of an XX merge is out of range once MERGE_CFG turns to a ZZ merge or clears TWO_PATCHES, and an entry with a = 8 is out of range once DISTANCE drops to 5. DIAG entries of data qubits whose space edge goes to the boundary are stored and never used. After rst_n every weight is 2, which gives unweighted growth by half edges. An edge of weight 2 grows when both of its ends have grown by one unit step each, or one end by two. Soft reset keeps the weights. Where an entry is stored depends on d and MERGE_CFG, so weights must be written after DISTANCE and MERGE_CFG.

Pauli frame. The block keeps the Pauli frame of the experiment: for each type and data qubit, the parity of the flips that the type's FRAME records have carried for that qubit since the FIRST header. FRAME_DATA returns the frame of the 16 data qubits 16 GROUP + k, bit k for the X graph and bit 16 + k for the Z graph, k from 0 to 15. A qubit number follows the bit order of the FRAME record payload, so an experiment at distance d has d^2 qubits in one-patch mode and 2d^2 + d in two-patch mode (strip qubits included). Bits of qubit numbers at or above the qubit count of the experiment that made the frame read 0, whatever DISTANCE and MERGE_CFG hold at the read. FRAME_SELECT may be written at any time, also while STATUS.BUSY is 1. A GROUP at or above ceil(Q / 16), where Q is the qubit count of D_MAX in the build's widest mode (19 in the mem build and 16 in the lsx build), is refused.

A record's flips enter the frame as its payload beats are sent. A FRAME_DATA read returns the frame as it stands after every payload beat whose handshake came in an earlier cycle than the read's access phase, so a read either holds all of a beat's 64 qubits or none of them, and the 32 bits of one read always come from one state of the frame. The corrections of a window therefore reach the frame only with its FRAME records. While a job peels and its records wait, a read returns the frame of the records sent before them. The frame is cleared by rst_n, by soft reset and by the handshake of an accepted FIRST header. While a soft reset runs, FRAME_DATA reads 0, and the record that finishes during it does not enter the frame. An abort leaves it as the records sent before the abort made it, until the next FIRST.

Counters count up by one per event and stop at 0xFFFF_FFFF. CTRL.CLEAR_COUNTERS and rst_n clear them, and soft reset does not. A packet counts in CNT_ROUNDS, and its events in CNT_DEFECTS, once the ingress has written its layer, which is before TREADY rises for the next header. A soft reset that comes first drops the counts not yet made, and a malformed packet counts in neither.

Interrupt. An IRQ_STATUS bit is set by its event and cleared by writing 1 to it. BACKLOG is set when the backlog reaches BACKLOG_LIMIT, DONE when a logical record has been sent, ERROR when an error record has been sent and SOFT_RESET_DONE when a soft reset completes. irq is high while any bit of IRQ_STATUS AND IRQ_ENABLE is 1.

Backlog. The backlog is the number of received layers of the basis type above the top of its oldest window that is not yet committed, and it is 0 while fewer layers are held. It never exceeds d + 1, because the history holds 3d + 1 layers.

Reset and soft reset
--------------------

While rst_n is low, s_axis_tready, m_axis_tvalid and s_apb_pready are 0, so no port accepts a transfer. As AXI4-Stream requires, the source may raise s_axis_tvalid only after the first clock edge with rst_n high. In the first cycle after rst_n rises every register holds its reset value and APB accesses complete, except WEIGHT_DATA accesses, which wait while STATUS.INIT_BUSY is 1. The block then initializes its work memories and the weight table in a sweep of a few thousand cycles, and s_axis_tready stays 0 until the sweep is done.

Writing 1 to CTRL.SOFT_RESET asks for a soft reset. The ingress discards beats up to the end of the packet in progress and then holds TREADY low. The record master finishes the record it has started, and no record starts after the cycle in which the CTRL.SOFT_RESET write completes. The engine drops its job, the histories are emptied and the work memories are initialized. Configuration, weights, counters, SEQ and IRQ_ENABLE are kept, and IRQ_STATUS bits BACKLOG, DONE and ERROR are cleared. Then CTRL.SOFT_RESET reads 0, IRQ_STATUS.SOFT_RESET_DONE is set and the ingress waits for a FIRST header. STATUS.BUSY reads 1 while a soft reset runs.

Errors and abort
----------------

An experiment runs from its FIRST header to its FINAL packet. An ABORT packet, and every malformed packet, aborts the experiment in progress:

#. The ingress takes the packet up to its TLAST. A malformed packet counts in CNT_ERRORS and gives an ERROR record with its code.
#. The engine stops its job and clears it. No correction of that job reaches the frame or the history.
#. The record master finishes the record it is sending, drops every record not yet started, empties the commit buffer and sends the ERROR record (if any) and then an ABORT record. No record but ERROR and ABORT starts after the cycle in which the aborting packet's last beat is taken.
#. The histories are emptied, CNT_ABORTS counts, and the ingress holds TREADY low until the clear is done. Then it waits for a FIRST header.

An ABORT packet with no experiment running gives an ABORT record too, and so does a malformed packet, after its ERROR record. The ABORT record's ROUND is the number of stabilizer and readout packets accepted in the experiment, and 0 with no experiment running. An ABORT or malformed packet after the FINAL packet leaves that experiment's jobs and records to finish and counts as a packet with no experiment running. Its ERROR and ABORT records follow the experiment's last record and carry the next SEQ and ROUND 0. The header is checked before the length, in the order BAD_KIND, NO_FIRST, BAD_ROUND, BAD_MERGE, and a packet with a header error is discarded through its TLAST without a length check. An ABORT header without TLAST is LATE_TLAST. Error codes:

====  ===========  ==================================================================
code  name         case
====  ===========  ==================================================================
1     EARLY_TLAST  TLAST before the packet's last beat
2     LATE_TLAST   no TLAST on the packet's last beat, beats are discarded through the
                   next TLAST
3     BAD_KIND     KIND above 5, or MERGE or SPLIT in the mem build or in one-patch mode
4     BAD_ROUND    ROUND out of order, FIRST with ROUND other than 0, FIRST during an
                   experiment, BULK, MERGE or SPLIT at or above R, FINAL not at R
5     NO_FIRST     BULK, MERGE, SPLIT or FINAL with no experiment running
6     WATCHDOG     a job's load and grow ran past WATCHDOG cycles, its window commits no flips
7     BAD_MERGE    a header out of the merge sequence of two-patch mode (table above)
====  ===========  ==================================================================

A watchdog end does not abort. Its job commits its rounds with empty FRAME records, the ERROR record follows them, and decoding goes on.

Requests that meet
------------------

===========================================================================  =========================================================
case                                                                         outcome
===========================================================================  =========================================================
counter read in the cycle it increments                                      either value, and the increment is never lost
CTRL.CLEAR_COUNTERS write and a counted event in its access phase            the event counts after the clear
IRQ_STATUS write-1 in the cycle its event sets the bit                       the bit stays set
configuration write and FIRST header in the same cycle                       the header waits, the write lands first
configuration write whose access phase is the cycle after a FIRST handshake  refused (BUSY is already 1)
CTRL.SOFT_RESET write and a header in one cycle                              the header waits until the soft reset is done
ABORT header while a record is being sent                                    that record ends normally at its TLAST, then ERROR (if
                                                                             any) and ABORT follow
final readout while the other type's job grows                               that job is abandoned and run again later, and only
                                                                             the FRAME interleaving of the two types changes
FRAME_DATA read in the cycle a FRAME payload beat is sent                    the read returns the frame without that beat
two lanes growing into one free detector                                     internal, no effect on any record
===========================================================================  =========================================================
