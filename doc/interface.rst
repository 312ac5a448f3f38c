Meldorf-RRM interface specification
===================================

Meldorf-RRM sits between the FTL read dispatcher, the 16 channel sequencers and the LDPC decoders. The dispatcher sends a read with a tag. The block looks up the history cache for the read's die, block and wordline zone, drives the die through op descriptors, collects hard-decoder results and steps through its recovery ladder until every codeword of the read has decoded or the ladder ends. It then returns exactly one completion for the tag.

Everything here is seen at the ports of ``rrm_top`` and in its registers. The soft read and XOR recovery sections also name events between the policy and those units (such as READOUT, RELEASE and DONE) where the outcome of a race depends on their order. They are not ports, and the reference model keeps them as its own events. Field positions are also given as ``localparam`` names in ``rtl/include/rrm_defs.vh``, and software sees the same values in ``sw/include/rrm_regs.h``.

Clock, reset and build parameters
---------------------------------

The block has one clock (``clk``, 320 MHz target) and one synchronous active-low reset (``rst_n``). APB runs on the same clock.

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``DIE_COUNT``
     - 128
     - dies, die ``d`` sits on channel ``d mod 16``
   * - ``CTX_COUNT``
     - 256
     - read contexts, equal to the number of FTL tags
   * - ``CACHE_SETS``
     - 1024
     - history cache sets of 8 ways
   * - ``CW_BITS``
     - 36864
     - codeword size in bits, four codewords per page
   * - ``SOFT_EN``
     - 1
     - soft-sense path present
   * - ``XOR_EN``
     - 1
     - die-stripe XOR recovery present

With ``SOFT_EN=0``, ``s_sense_tready`` and ``s_sdec_ready`` are held low, ``m_llr_tvalid`` is low, and the ladder skips soft read. With ``XOR_EN=0`` the ladder skips XOR recovery, and ``m_axi`` is idle when the soft path is also left out.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - protocol
     - use
   * - ``s_req``
     - in
     - AXI4-Stream, 128-bit TDATA, TLAST
     - read and abort requests, TLAST closing a multi-plane packet
   * - ``m_cpl``
     - out
     - AXI4-Stream, 128-bit TDATA
     - one completion per accepted read
   * - ``m_op``
     - out
     - AXI4-Stream, 128-bit TDATA, 4-bit TDEST, 32-bit TUSER, TLAST
     - op descriptors to the channel sequencers
   * - ``s_opst``
     - in
     - AXI4-Stream, 128-bit TDATA
     - op status
   * - ``s_sense``
     - in
     - AXI4-Stream, 256-bit TDATA, 16-bit TUSER, TLAST
     - soft-sense data
   * - ``m_llr``
     - out
     - AXI4-Stream, 256-bit TDATA, 96-bit TUSER, TLAST
     - LLRs to the soft decoder
   * - ``s_hdec``
     - in
     - valid/ready, 64 bits
     - hard decoder results
   * - ``s_sdec``
     - in
     - valid/ready, 64 bits
     - soft decoder results
   * - ``s_erase``
     - in
     - valid/ready, 24 bits
     - erase notify
   * - ``m_axi``
     - out
     - AXI4, 48-bit address, 256-bit data, 4-bit ID
     - buffer memory
   * - ``s_apb``
     - in
     - APB4, 16-bit address, 32-bit data
     - registers and tables
   * - ``usec_count``
     - out
     - 16 bits
     - free-running microsecond count, the time base of decode deadlines
   * - ``irq``
     - out
     - level
     - interrupt

Every valid/ready port follows the AXI4-Stream rule: once valid is raised, it stays raised with a stable payload until ready is seen. Unused and reserved bits are driven zero on outputs and ignored on inputs.

Read and abort requests (``s_req``)
-----------------------------------

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - [7:0]
     - tag
     - the FTL's tag, also the context number
   * - [9:8]
     - kind
     - 0 read, 1 abort, 2 and 3 reserved
   * - [10]
     - host
     - 1 host read, 0 background read
   * - [22:16]
     - die
     -
   * - [25:24]
     - plane
     -
   * - [27:26]
     - page type
     - 0 LSB, 1 CSB, 2 MSB, 3 TSB
   * - [31:28]
     - codeword mask
     - codewords of the page to recover
   * - [45:32]
     - block
     -
   * - [57:48]
     - wordline
     -
   * - [79:64]
     - time budget
     - microseconds, 0 takes ``TIME_BUDGET``
   * - [127:80]
     - buffer address
     - byte address of codeword 0, codeword ``i`` at ``+ i * CW_BITS / 8``

A read is accepted when its tag is below ``CTX_COUNT`` and not live and its die is below ``DIE_COUNT``. A read whose die is at or above ``DIE_COUNT``, or whose tag is at or above ``CTX_COUNT`` in a build with fewer than 256 contexts, is dropped, counted in ``BAD_REQ`` and raises the bad-request interrupt, whether or not its tag is live. The block then allocates the context, steps its generation, binds it to the active table bank and sets its deadline to the current microsecond plus the time budget. The wordline zone comes from the three boundary registers: zone 3 if the wordline is at or above ``ZONE2``, else 2 at or above ``ZONE1``, else 1 at or above ``ZONE0``, else 0.

A tag is live from the handshake of its read until the handshake of its completion on ``m_cpl``, and a read in the cycle of that completion handshake still finds it live. A read whose tag is live is dropped. The live job is untouched, ``DUP_TAG`` counts and its interrupt is raised. An abort names a tag. It acts on a live job and is otherwise dropped, counted in ``BAD_REQ`` and raises the bad-request interrupt, as is a request of a reserved kind.

``s_req_tready`` is low during reset, during the history cache's reset sweep (about 2,100 cycles after reset at full size), while the first-step buffer of the scheduler is full, while an XOR member read is being taken in, and while the abort queue has fewer than two free entries. The abort queue holds one abort per context, so it fills only when aborts of live tags are repeated. Otherwise one request is accepted every cycle.

``s_req_tlast`` marks the last transfer of a packet. A packet of reads of one page on several planes is a multi-plane read (see Multi-plane reads), and a single read carries ``s_req_tlast`` set. With ``PLANE_CFG.independent`` clear the block ignores it.

A job's deadline has passed once the microsecond count is strictly later than the request's microsecond plus its budget, compared modulo 2^20. This count is the block's 20-bit microsecond count, whose low 16 bits are ``usec_count``.

Completions (``m_cpl``)
-----------------------

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - [7:0]
     - tag
     -
   * - [11:8]
     - status
     - see the table below
   * - [15:12]
     - pass mask
     - codewords that decoded
   * - [18:16]
     - method
     - ladder stage of the last step: 0 first read, 1 defaults, 2 table, 3 valley, 4 soft, 5 XOR, 7 none
   * - [19]
     - hit
     - the history cache hit at intake
   * - [20]
     - clamp
     - a table value or a valley read was clamped to its level's legal range. A prediction clamp does not set it (see Clamp of predicted reads)
   * - [21]
     - untrusted
     - a decode passed with more corrected bits than ``TRUST``
   * - [31:24]
     - read count
     - die steps of the job with at least one op sent on ``m_op``
   * - [37:32]
     - table step
     - last table step index used, 0 when none

.. list-table::
   :header-rows: 1

   * - status
     - value
     - meaning
   * - OK
     - 0
     - every codeword of the mask decoded
   * - UNCORRECTABLE
     - 1
     - the ladder ended with codewords still failing
   * - ERASED
     - 2
     - the ones count reached ``ERASED_ONES``
   * - PROGRAM_INTERRUPTED
     - 3
     - the ones count was at or below ``PI_ONES``
   * - ABORTED
     - 4
     - an abort request ended the job
   * - OP_TIMEOUT
     - 5
     - an op of the job, or of its die, timed out
   * - OP_ERROR
     - 6
     - a sequencer reported failure
   * - DEADLINE
     - 7
     - the time budget ran out
   * - BUS_ERROR
     - 8
     - an AXI4 error response (XOR recovery only)

The method field gives the ladder stage of the last step that ran, whatever the status. A step has run once it is handed to the scheduler for its die, even when the job completes before any op of the step is sent, as when the step waits behind an op that times out. The read count counts only die steps that sent an op. The pass mask leaves out the decodes of a step that ended with an op error, an op timeout or a die-invalidate, also when the job then completes DEADLINE or ABORTED. Table step ``k`` (1 to N) reads retry table entry ``k - 1``, and the table step field reports the last ``k`` reached. When the job completes OK, its cache update carries the offsets of the read at the valley estimate where the valley search ran, and otherwise those of the step in which its last failing codeword passed, less the job's temperature term in both cases. A pass on the first read after a hit sends the zone entry's own levels (see Wordline interpolation), and a job whose search ended early after its last failing codeword had passed sends none (see End of the search). A job recovered by soft read or XOR recovery sends no cache update, because its offsets alone did not decode.

Every accepted read gets exactly one completion. A job completes within its time budget plus one ``OP_TIMEOUT``, one decode timeout (the ``DEC_DEADLINE`` in force at its last DATA_OUT, plus 2 µs) and 1 µs. A job whose soft step reaches its decode timeout before READOUT, or ends on an op error, an op timeout or a die-invalidate after a DATA_OUT of the step went out, can take one more drain span (see ``DEC_DEADLINE`` under Registers) and 5 µs for the drain, and a job stopped in its soft step can take as much when the channel sends sense packets after the status of their DATA_OUT, because a slot's decode deadline counts from its last sense (see Readout). A member of a multi-plane read has the longer bound given under Multi-plane reads. Deadlines and decode timeouts are found by a sweep that visits the 272 contexts one per cycle, so a timer fires at most about 272 cycles after it expires. The 1 µs covers that sweep at ``USEC_DIV`` of 272 or more (320 at 320 MHz). A testbench that runs the microsecond faster must allow the sweep on top.

Op descriptors (``m_op``)
-------------------------

The header rides in TDEST and TUSER. TDEST is the channel (``die mod 16``).

.. list-table::
   :header-rows: 1

   * - TUSER bits
     - field
   * - [8:0]
     - context (511 for a RESTORE that no job owns)
   * - [12:9]
     - generation
   * - [16:13]
     - op sequence number of the die
   * - [19:17]
     - op type: 0 SET_OFFSETS, 1 READ, 2 SENSE, 3 DATA_OUT, 4 RESTORE, 5 PLANE_READ
   * - [26:20]
     - die
   * - [28:27]
     - plane: the plane of the job's request, or of a RESTORE with ``PLANE_CFG.independent`` set, 0 for a RESTORE of the whole die

The first beat carries byte slots 0 to 11 of the expanded template in TDATA[95:0] (slot ``i`` in ``[8i+7:8i]``) and the slot count in TDATA[100:96]. A second beat follows when the count is above 12 or the op is a DATA_OUT. TLAST marks the last beat.

.. list-table::
   :header-rows: 1

   * - second beat bits
     - field
   * - [31:0]
     - byte slots 12 to 15
   * - [35:32]
     - codewords to decode normally (DATA_OUT)
   * - [39:36]
     - codewords to decode syndrome-only (DATA_OUT)
   * - [40]
     - destination: 0 hard decoder, 1 soft slot
   * - [43:41]
     - soft slot
   * - [47:44]
     - soft slot generation
   * - [50:48]
     - sense index
   * - [56:51]
     - step number of the job
   * - [111:64]
     - buffer address of the first codeword in the masks
   * - [127:112]
     - decode deadline, in ``usec_count`` units

The block issues at most one op per die at a time. The next op of a die is issued only after the status of the previous one returned OK. Descriptors of other dies may wait inside the block so that the first op of a new read reaches ``m_op`` within its latency budget. First ops are ranked by die. An idle die whose waiting first steps include a hit ranks with the hits, and otherwise with the misses, and each die ranks by the handshake of the read whose first step found it idle. Dies with hits go out ahead of dies with misses, each kind in that order, and within a die its queues decide (host before background, then queue order). A die whose first step has waited 7 cycles or more in the scheduler is served round robin among the dies of its kind that have waited as long. A group step ranks by its first member. Ops that are not first ops wait behind first ops for at most the ``SCHED`` first-step aging bound.

A hard die step is an optional SET_OFFSETS, a READ, and one DATA_OUT. SET_OFFSETS is issued when any level of the job's page type is not known to hold exactly the step's offset on the die. A READ or SENSE is issued only when every level of the job's page type is known to hold the step's offset. The decision is taken when the op issues. RESTORE sets all 15 levels to zero. It is issued when firmware asks for it through ``DIE_CMD``, and, with ``CTRL.auto_restore`` set, when a die goes idle with both its queues empty and a known non-zero level. With ``PLANE_CFG.independent`` clear, a ``DIE_CMD`` restore always sends one RESTORE, even when every level is known to be zero. A write of ``CTRL.auto_restore`` reaches the scheduler one cycle after the APB access that writes it. With ``PLANE_CFG.independent`` set, levels are tracked and restored per plane, and the first step of a multi-plane read is a group step of SET_OFFSETS, PLANE_READ, READ and DATA_OUT ops (see Multi-plane reads).

Op status (``s_opst``)
----------------------

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - [8:0]
     - context, as in the descriptor
   * - [12:9]
     - generation
   * - [16:13]
     - op sequence number
   * - [19:17]
     - op type
   * - [26:20]
     - die
   * - [28:27]
     - result: 0 OK, any other value failure
   * - [39:32]
     - check byte

The check byte is a CRC-8 with polynomial 0x07, initial value 0, no reflection and no final XOR, over the bytes [7:0], [15:8], [23:16] and [31:24] in that order. ``s_opst_tready`` is high whenever the block is out of reset.

.. list-table::
   :header-rows: 1

   * - status received
     - action
   * - check byte wrong
     - dropped, ``CORRUPT_STATUS`` counts, the op later times out
   * - no op outstanding on the die, or context, generation, sequence or type differs
     - dropped, ``STALE_STATUS`` counts
   * - matches, OK
     - the op is done. A SET_OFFSETS or RESTORE makes its levels known with their values
   * - matches, failure
     - every level of the die becomes unknown, the job completes OP_ERROR
   * - none before ``OP_TIMEOUT`` µs
     - every level of the die becomes unknown, the job completes OP_TIMEOUT, and the die goes out of service

A job whose step failed or timed out before any DATA_OUT of the step went out completes at once. Otherwise it completes after the step's decodes have reported or timed out.

An op timer starts when the last beat of the descriptor is accepted and is checked once every 128 cycles. A die out of service gets no further op, because its channel may still hold the stuck descriptor and a beat on ``m_op`` cannot be withdrawn. Jobs queued for it, and jobs that arrive for it, complete OP_TIMEOUT without an op. The die returns to service when the late status of exactly that op arrives (it is consumed and its levels stay unknown) or when firmware writes ``DIE_CMD`` release, which states that the channel has discarded the op. A release takes effect only on a die that is already out of service. A release of a die in service is dropped, so an op outstanding on it keeps its record and its status ends the step as usual. A status dropped for a bad check byte is never seen again, so after it the die stays out of service until firmware releases it.

Multi-plane reads
-----------------

A QLC die has four planes, and a read of one page in several planes takes one array read instead of one per plane. The FTL knows its stripe layout, so it asks for such a read by sending the reads of one page on several planes as one ``s_req`` packet. Dies that keep read offsets per plane then read every plane at its own offsets. Multi-plane reads are used only with ``PLANE_CFG.independent`` set, which states that the attached dies keep offsets per plane.

Blocks and keys
~~~~~~~~~~~~~~~

A block number is unique within its die, and the request's plane field names the plane that the block lies in. The cache key, the block generation and the erase key stay on die, block and zone, so each plane's block has entries of its own and learns its own offsets. An erase names a die and a block as before.

Packets
~~~~~~~

Every transfer on ``s_req`` belongs to a packet. A packet ends with the transfer that carries ``s_req_tlast``, whatever its kind and whether or not it is dropped, or when ``PLANE_CFG.gap`` cycles pass with no transfer on ``s_req`` after its last transfer. With a transfer in cycle ``t`` and none in cycles ``t + 1`` to ``t + gap``, the packet ends after cycle ``t + gap``, and a transfer in cycle ``t + gap + 1`` starts a new one. A gap of 0 acts as 1. A single read is a packet of one, with ``s_req_tlast`` set.

With ``PLANE_CFG.independent`` set, the reads of a packet are grouped:

* The first accepted read of a packet opens a group when it does not carry ``s_req_tlast``. It takes a free group slot and becomes member 0. When no slot is free, it is taken singly and so are the other reads of its packet.
* A later accepted read of the packet joins the open group as its next member when it has the same die, wordline, page type, host bit and bound table bank as the group's first member and a plane that no member of the group has. Otherwise it is taken singly.
* The group closes when its packet ends or when its fourth member joins. Members count as they join, so a member that has since left (see Errors inside a group step) still counts toward the four. A closed group takes no member, so later reads of its packet are taken singly.
* Requests that are dropped (bad request, duplicate tag) and aborts are never members. An abort acts at once as always. An XOR member read that the block takes in between two transfers of a packet is not a transfer on ``s_req`` and is never a member.
* A read taken singly runs exactly as a read does outside a packet. ``COUNTER 28`` counts each accepted read of a packet that is taken singly, except the first accepted read of its packet when it carries ``s_req_tlast``, which is an ordinary single read.

With ``PLANE_CFG.independent`` clear, ``s_req_tlast`` is ignored, every read is single and ``COUNTER 28`` does not count. ``s_req_tready`` does not depend on ``s_req_tlast``, on the packet or on free group slots.

The block has 128 group slots. A slot is held from the read that opens its group until the group has closed and then either the status of its last DATA_OUT has returned or no member is left in it. Members that leave before their group is picked (see Errors inside a group step) never free a slot that is still open, so a read of the packet never joins a freed slot.

Plane mode and the offset tracker
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The block tracks 15 levels and a known bit for each level of each plane of each die. With ``PLANE_CFG.independent`` clear, a SET_OFFSETS or RESTORE sets its levels on every plane of its die, which is what a die that keeps one set of offsets does. With it set, a SET_OFFSETS or RESTORE sets its levels on its own plane only. An op error, an op timeout, a die-invalidate and reset make every level of every plane of the die unknown. A READ, PLANE_READ or SENSE is issued only when every level of the job's page type is known on the op's plane and equal to the step's value, checked when the op issues. The plane of a job's op is the plane of its request.

A RESTORE with ``PLANE_CFG.independent`` set is one op per plane, in increasing plane order, each taking the die like a job's step:

* ``CTRL.auto_restore`` restores each plane that holds a known non-zero level, while the die is idle with both queues empty;
* ``DIE_CMD`` restore restores each plane that has a level not known to be zero, and sends no op when every level of every plane is known to be zero.

With ``PLANE_CFG.independent`` clear, RESTORE is one op for the die.

Group step
~~~~~~~~~~

A group waits in its die's host or background queue, by its members' host bit, at the place where its first member's job would have been linked, and it is eligible as soon as that member's first step is written, so the die is taken at the group's first member. From its pick until the status of its last DATA_OUT, the group holds the die. Every op of a group step carries its member's context, generation and step number (0), and its address bytes come from its member's request. The ops of the step are:

#. a SET_OFFSETS for each member whose plane does not hold the member's first-read offsets, checked in the members' order of arrival, one after the other as each status returns OK. These may go out while the group is still open;
#. once the group has closed and every member has been checked and set, a PLANE_READ for each member but the last, in order of arrival, and a READ for the last member;
#. one DATA_OUT for each member in the same order, each with its own codeword mask, buffer address and decode deadline.

No SET_OFFSETS goes out between a PLANE_READ and its READ, and no two PLANE_READs of one multi-plane operation name one plane. A group left with one member issues SET_OFFSETS if needed, READ and DATA_OUT, exactly as a single read does. While the group waits for more members or for its close, it holds the die with no op outstanding. ``COUNTER 27`` counts each READ that ends a multi-plane operation (a READ that follows at least one PLANE_READ), when it is issued.

Each member's step ends at the status of its own DATA_OUT and goes to the retry ladder as the first step of a single read does, with the result that a single job in its place would get. Every later step of a member is a single-plane step. A member joins only as its first step, so a member read's repeat, table steps, valley search, soft read and XOR recovery all run as for a single read.

A member whose first step reaches a group whose step has already ended (after an op error, a timeout or a die-invalidate, while the group was still open) runs that first step as a single read.

Errors inside a group step
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each member's step ends as a single job's step would in its place:

* An op that reports failure, or times out, ends the step of every member whose DATA_OUT status has not returned OK, with OP_ERROR or OP_TIMEOUT. Every level of every plane of the die becomes unknown, and after a timeout the die goes out of service, as for a single job. A member whose DATA_OUT went out ends after that DATA_OUT's decodes have reported or timed out.
* A status with a wrong check byte is dropped and counted, and the op then times out.
* A die-invalidate while the group holds the die taints the group step at its next op boundary: at the status of the op that is outstanding, or at once when the group holds the die with no op outstanding. Every member whose DATA_OUT has not gone out ends TAINTED and repeats its first read at the same offsets under a new step number as a single read. A member whose DATA_OUT is outstanding ends TAINTED at that status and repeats once that DATA_OUT's decodes have reported or timed out, so it never completes while that decode can still write its buffer. A member whose DATA_OUT status has returned OK has already ended. The die is then released. A PLANE_READ that was decided in the cycle of the die-invalidate, or was already on its way to ``m_op``, still goes out, and the group step then ends with no READ. The die-invalidate states that the die was reset or its offsets changed, and a reset die has dropped the planes that its PLANE_READs noted, so the next op of the die can be any op.
* An abort or a deadline of a member before its group is picked removes the member, and the job completes at once. A group whose members have all left stays in its queue, is never eligible, and leaves the queue and frees its slot when it closes. A closed group whose members have all left frees its slot at once.
* An abort or a deadline of a member after its group is picked leaves the member in the group step to its end, as for a single job that holds its die.

A group member therefore completes within its time budget plus twelve ``OP_TIMEOUT`` periods (four SET_OFFSETS, three PLANE_READs, the READ and four DATA_OUTs), ``PLANE_CFG.gap`` cycles, one decode timeout and 1 µs.

Latency
~~~~~~~

A single read keeps its budget: on a history hit with an idle die, its first op is accepted on ``m_op`` within 10 cycles of its ``s_req`` handshake. A packet is one request in several transfers, so on history hits with an idle die, the first op of its group step is accepted on ``m_op`` within 10 cycles of the handshake of the read that closes the group (its ``s_req_tlast`` read or its fourth member), whatever other dies do. A group closed by its gap, or by a transfer that is not a member, has no bound of its own beyond that gap. Because the group takes the die at its first member, a first op that is a SET_OFFSETS usually goes out sooner. One request per cycle is still accepted while packets arrive.

Decoder results (``s_hdec`` and ``s_sdec``)
-------------------------------------------

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - [8:0]
     - context
   * - [12:9]
     - generation
   * - [18:13]
     - step number
   * - [20:19]
     - codeword index
   * - [21]
     - pass (for a syndrome-only decode, syndrome weight zero)
   * - [33:22]
     - corrected bits, saturating at 4,095
   * - [46:34]
     - initial syndrome weight
   * - [62:47]
     - ones count of the hard-read data
   * - [63]
     - syndrome-only decode

The decoder takes its data straight from the channel and writes corrected data to the buffer address of the DATA_OUT. A syndrome-only decode writes nothing. A result is classified in this order: ERASED when the ones count is at or above ``ERASED_ONES``, PROGRAM_INTERRUPTED when it is at or below ``PI_ONES``, UNTRUSTED when it passed with more corrected bits than ``TRUST``, then PASS or FAIL. Erased and program-interrupted pages are checked first because an all-zero page is a valid codeword. An untrusted pass counts as a failure and sets the completion's untrusted bit. A syndrome-only decode is classified in the same order, but only its ERASED and PROGRAM_INTERRUPTED classes act: they end the job as for any decode, while its pass, fail or untrusted class neither passes nor fails a codeword and never sets the untrusted bit. It still gives its step's metric and disparity. A result whose context, generation or step is not the job's current step is dropped and counted in ``STALE_DECODE``.

The soft decoder receives the id, buffer address and deadline in ``m_llr`` TUSER, so both decoders see the same deadline rule.

The two result ports share one input, which takes at most one result per cycle. When both are valid they are served round robin. Neither ready is raised while the 4-entry queue behind the input has no room, and a ready may depend on its valid.

Soft-sense data and LLRs
------------------------

.. list-table::
   :header-rows: 1

   * - ``s_sense`` TUSER bits
     - field
   * - [2:0]
     - slot
   * - [6:3]
     - slot generation
   * - [12:7]
     - step number
   * - [15:13]
     - sense index

.. list-table::
   :header-rows: 1

   * - ``m_llr`` TUSER bits
     - field
   * - [8:0]
     - context
   * - [12:9]
     - generation
   * - [18:13]
     - step number
   * - [20:19]
     - codeword index
   * - [36:21]
     - decode deadline
   * - [84:37]
     - buffer address

Each ``m_llr`` beat carries 64 four-bit LLRs, and a packet is one codeword. TUSER is the same on every beat of a packet, and its bits [95:85] are zero.

In builds with the soft path, ``s_sense_tready`` is high whenever the block is out of reset, so a beat is taken in every cycle in which it is offered, the first cycle after reset included. The slot, slot generation, step and sense index of a packet are taken from its first beat.

History cache
-------------

The cache holds 8,192 entries in ``CACHE_SETS`` sets of 8 ways. An entry's key is the die, block and zone. The set index is an XOR fold of the 23-bit key ``{die, block, zone}`` (zone in the lowest bits): key bit ``i`` is XORed into index bit ``i mod 10``. The block generation slot is the XOR fold of the 21-bit ``{die, block}`` into 11 bits the same way.

An entry holds 15 offsets as signed 8-bit values (-128 to +127), a valid bit per page type and a 4-bit confidence. The offsets are those at the reference temperature (see Temperature compensation), which with compensation disabled are the offsets as read. A lookup hits when a valid way of the set has the key, its parity is good and the entry is valid for the job's page type. It then returns the entry's offsets for that page type's levels (the other levels of the result are the entry's own and are not used) and its confidence. Lookups do not change the ages.

A job sends a cache update when it completes OK and it either hit at lookup or needed more than its first read, except a job whose valley search ended early after its last failing codeword had passed (see End of the search). A job that missed and passed at the defaults on its first read sends nothing, and so does one that passed on that first read at its temperature term, clamped or not. A first read that a die-invalidate makes the block repeat is still the job's first read, so a miss that passes on the repeat sends no update. The update carries the offsets of the page type's levels from the read at the valley estimate where the search ran, and otherwise from the step in which the last failing codeword passed, less the job's temperature term (for a pass on the first read after a hit, the zone entry's levels as the lookup returned them), and is dropped when the block's generation moved since the lookup. An update of a key that is present merges the page type's levels into the entry and keeps the other page types' levels. If the page type was valid with exactly these levels, the confidence counts up, saturating at 15. Otherwise it restarts at 1. An update of a key that is absent takes a victim way, which is the lowest-numbered invalid or parity-failed way, else the oldest way, and starts from zero offsets with only this page type valid. Every update makes its way the youngest (true LRU over the eight ways, ages 0 to 7, way ``w`` at age ``w`` after reset).

An erase invalidates the ways of that block in its four zone sets and then steps the block's generation.

Wordline interpolation
~~~~~~~~~~~~~~~~~~~~~~

The retention shift of a block changes along its wordlines, so a zone's entry fits best near the wordline that taught it. With ``INTERP_CFG.enable`` set, we take each entry as the offsets at its zone's centre wordline and move the first read of a hit part of the way toward the entry of the adjacent zone on the read's side. With ``INTERP_CFG.edge`` also set, a read that has no usable zone on its side extrapolates away from the zone on its other side. Only the first read changes, and a first read that a die-invalidate makes the block repeat (see Ordering and races) is repeated at the same offsets. Every later step of the ladder is as before.

Zones and centres are formed from the boundary registers with signed arithmetic:

* zone ``z`` starts at ``F_z``, with ``F_0 = 0``, ``F_1 = ZONE0``, ``F_2 = ZONE1`` and ``F_3 = ZONE2``;
* it ends at ``last_z = F_(z+1) - 1`` for zones 0 to 2, and at ``last_3 = WL_LAST``;
* a zone with ``last_z < F_z`` is empty;
* the centre is ``c_z = floor((F_z + last_z) / 2)``.

A read at wordline ``w`` in zone ``z`` (the zone rule under Read and abort requests is unchanged) first looks at the zone on its own side, ``s = z - 1`` when ``w < c_z`` and ``s = z + 1`` when ``w > c_z``. A zone ``m`` pairs with ``z`` when ``m`` is 0 to 3, neither ``z`` nor ``m`` is empty, and ``D = |c_m - c_z|`` is not 0. The read's neighbour ``n`` and its sign are chosen as follows:

* with ``INTERP_CFG.enable`` clear, or ``w = c_z``, or zone ``z`` empty, there is no neighbour;
* otherwise, when ``s`` pairs with ``z``, the read interpolates with ``n = s``;
* otherwise, with ``INTERP_CFG.edge`` set, the read looks at the zone on its other side, ``o = z + 1`` when ``w < c_z`` and ``o = z - 1`` when ``w > c_z``, and when ``o`` pairs with ``z`` the read extrapolates with ``n = o``;
* otherwise there is no neighbour.

The reads that extrapolate are therefore those in the lower half of zone 0, those in the upper half of zone 3, and those whose own side holds an empty zone, when the zone on the other side pairs. Two adjacent zones that are both non-empty always have different centres, because ``c_z <= last_z < F_(z+1) <= c_(z+1)``, so the rule on ``D`` never refuses such a pair. A read in zone 3 at a wordline past ``WL_LAST`` lies above the zone's centre, so with the edge bit set it extrapolates from zone 2 when zones 2 and 3 pair, and it has no neighbour otherwise. A wordline past ``WL_LAST`` that the zone rule puts in another zone follows the rules above. With a neighbour, ``d = |w - c_z|``, ``D = |c_n - c_z|`` and the weight is ``t = min(15, floor(16 d / D))`` sixteenths.

The lookup reads the zone's set and, when there is a neighbour, the neighbour's set in the same cycle. The neighbour qualifies when all of these hold:

* the zone's entry hits as above;
* a valid way of the neighbour's set holds the key ``{die, block, n}`` with good tag parity, and its data has good parity;
* the neighbour's entry is valid for the job's page type;
* both entries have a confidence of at least ``INTERP_CFG.min_conf``.

With ``z_L`` and ``n_L`` the two entries' offsets of level ``L`` and ``r_L = round((n_L - z_L) * t / 16)``, halves rounded away from zero, the first read's predicted value of every level ``L`` of the job's page type is ``z_L + r_L`` when the read interpolates and ``z_L - r_L`` when it extrapolates. When the neighbour does not qualify, ``r_L = 0`` and the predicted value is ``z_L``. Temperature compensation adds its term to each of these values (see Temperature compensation). Before the term, an interpolated value lies between ``z_L`` and ``n_L``. An extrapolated value can lie outside both entries and outside the 7-bit offset range, so the value is formed at full width and then clamped as Clamp of predicted reads states. A miss is not changed by the neighbour. The hit flag, the confidence reported for health and the hit counters are those of the zone's entry alone.

A job whose last failing codeword passed on its first read after a hit sends the zone entry's own levels ``z_L`` in its cache update, as the lookup read them, whether its first read was interpolated, extrapolated, clamped or none of these. The entry is then confirmed and its confidence counts up by the rule above. Every other job that sends an update sends the offsets of the read that Completions names, with no correction for the interpolation (temperature compensation subtracts its own term, see Temperature compensation). The update never looks at the neighbour, so a neighbour that changes, is evicted or raises its confidence between a job's lookup and its update changes nothing in that update.

A parity error in the neighbour's set is found as in the zone's set: in the tag of any way, and in the data of the way that holds the neighbour's key. This holds for a neighbour that the read extrapolates from as well. It sets ``r = 0`` and does not turn the zone's hit into a miss. It raises a cache parity event with the neighbour's key (die, block and zone ``n``) and the lookup's context, sets the parity interrupt and counts in ``COUNTER 10``. When one lookup finds errors in both sets, it raises two events and counts once. The two events wait in staging buffers of their own (see Health monitor), so they may enter the event queue in either order. The lookup asks the update pipeline to clean up the failed ways of the zone's set, or of the neighbour's set when the zone's set has none. A clean-up that meets another one still waiting is dropped, and the failed way stays the preferred victim until a later lookup or update cleans it.

A request sees the boundaries, ``WL_LAST`` and every field of ``INTERP_CFG`` (``edge`` included) of one register state. A write to any of them is seen by requests taken at ``s_req`` from the fourth cycle after the write's APB access cycle on, and every earlier request sees the values before the write. This holds for the zone rule as well as for the interpolation and the extrapolation.

Temperature compensation
~~~~~~~~~~~~~~~~~~~~~~~~

The offsets that a read needs also move with the difference between the die's temperature when it is read and when it was programmed. An entry learned while its die was cold would mislead a read while it is hot, so with ``TEMP_CFG.enable`` set the cache keeps every entry as offsets at the reference temperature ``T_ref``, and each predicted read adds a term for the die's present temperature.

Firmware writes each die's temperature in degrees C into ``DIE_TEMP`` as often as it likes, and loads each bank with a signed coefficient ``k_L`` per level in 1/64 DAC step per degree, taken from the NAND's characterization (see Table banks). For a job of die ``d`` bound to bank ``b``, the term of level ``L`` is

``c_L = sat(round(k_L * (DIE_TEMP[d] - T_ref) / 64))``

with every value signed, halves rounded away from zero, and ``sat`` limiting the result to -64 to +63. The product is exact (``k_L`` -128 to +127 and the difference -255 to +255). With ``TEMP_CFG.enable`` clear, ``c_L = 0`` for every level. Every level has a term, and only those of the job's page type are used.

The term enters every predicted read of the job:

* the first read of a hit reads ``z_L + r_L + c_L`` when it interpolates or uses the entry as it stands, and ``z_L - r_L + c_L`` when it extrapolates, with ``z_L`` and ``r_L`` as in Wordline interpolation;
* the first read of a miss reads ``c_L``;
* the read at the defaults after a failed hit reads ``c_L``, because ``c`` is the job's default.

Each value is formed at full width and then clamped as Clamp of predicted reads states. Table steps, valley steering reads, probes and estimate reads, and soft reads are absolute values as before and do not add ``c``. The valley search starts from the best step so far, so it follows the temperature by itself.

A job keeps the term its lookup formed until it completes. Its read at the defaults and its cache update use that term, whatever has been written to ``DIE_TEMP``, ``TEMP_CFG`` or the other bank since. Its coefficients come from the bank it is bound to, which cannot be written while the job is live.

A job whose cache update carries the offsets ``v_L`` of a read (see Completions) sends ``v_L - c_L`` for each level of its page type, so that the entry holds offsets at ``T_ref``. Both values lie in -64 to +63, so the difference lies in -127 to +127 and is stored without saturation. A value saturated to 7 bits would read back wrong at every later read at that temperature, and the zone would never settle. A job whose last failing codeword passed on its first read after a hit sends the zone entry's own levels ``z_L`` as before, which are already at ``T_ref``. The term comes from firmware's coefficients and the sampled temperature and never from the cache, so subtracting it feeds nothing back into the entries.

A request samples its die's ``DIE_TEMP`` entry and ``TEMP_CFG`` under the register-state rule of the boundaries: a write is seen by requests taken at ``s_req`` from the fourth cycle after the write's APB access cycle on, every earlier request sees the values before the write, and a request never mixes values from before and after a write. An XOR member read samples in the cycle in which intake takes it.

``T_ref``, ``TEMP_CFG.enable`` and the coefficients give every stored entry its meaning, so a change of any of them misleads the first reads of every entry learned before it until recoveries relearn the entries. Firmware sets them before read traffic starts. No command clears the whole cache, so firmware that must change them later resets the block, or accepts the relearning. A run that compares compensation disabled with enabled must warm its cache with the setting it measures.

With ``CTRL.auto_restore`` set, a die that goes idle with a non-zero level is restored to zero. With compensation enabled, the first read of a miss on such a die reads at ``c`` and so needs a SET_OFFSETS first, where it would have needed none at zero. Firmware that enables compensation should weigh that cost before it keeps auto-restore on.

Clamp of predicted reads
~~~~~~~~~~~~~~~~~~~~~~~~

Every first read, of a hit or of a miss, and the read at the defaults after a failed hit are clamped level by level to the legal range in the job's table bank, for every level of the job's page type. A predicted value below the level's legal minimum reads the minimum, and otherwise a value above the legal maximum reads the maximum, as for a table value. The first read of a miss and the read at the defaults are the job's temperature term. With compensation disabled that is zero, so they are then clamped only where zero lies outside a legal range. The range is that of the level map of the bank the job is bound to. That bank cannot be written while the job is live, so the range does not change under a job.

A read with at least one clamped level is a prediction clamp. ``COUNTER 26`` counts one for each first read that is a prediction clamp, when the lookup forms it, and one for each read at the defaults that is a prediction clamp, when the job's step at the defaults is handed to the scheduler (the point at which a step has run, see Completions). A step at the defaults that is then aborted while it waits for its die has been counted. A first read or a read at the defaults that a die-invalidate makes the block repeat is not counted again. The counter adds two when both kinds are counted in one cycle, and it saturates like the other counters. A prediction clamp raises no health event and no interrupt, does not count in ``COUNTER 11`` and does not set the completion's clamp bit, because on a hot or cold die, or for a zone learned under a wider range, it is routine. On a die far from ``T_ref`` every first read can clamp, and an event for each would fill the event queue. A table step with a clamped value keeps its clamp bit, its clamp event and its count in ``COUNTER 11``, and a valley read whose level is clamped keeps its clamp bit and event.

A pass on a clamped first read confirms the zone's entry as any first-read pass after a hit does (see Wordline interpolation). A job whose last failing codeword passes at the clamped defaults goes on to valley search where it is enabled, and otherwise sends the offsets that read, less the job's temperature term (see Temperature compensation).

Valley search
-------------

A job whose codewords still fail after its table steps (or as many as ``STEP_BUDGET`` allows) enters valley search, with ``VALLEY_CFG.enable`` set. So does a job whose last failing codeword passes at the read at the defaults or at a table step, in place of completing there. The ladder walks away from the defaults, so it stops at the near edge of the range of offsets in which the job's codewords decode, and other wordlines of the zone can fall outside that range when the entry holds the edge. The search finds the floor of the valley for the cache update (see End of the search). A pass at the first read never enters the search. The search moves one scalar shift ``t`` along the direction of the job's page type, first in a steering phase on the ones-count disparity and then in a fit on the metric. ``VALLEY_CFG`` and ``VALLEY_SAT`` are read once per search, when it starts.

Metric, disparity and saturation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The metric of a step is the sum of initial syndrome weights over the job's fixed codeword set (every codeword of the mask that failed its first read, including those that passed since, which are decoded syndrome-only). A codeword that passed at the job's first read is not decoded again. The disparity of a step is the sum over the fixed set of the ones count minus ``CW_BITS / 2``. Firmware signs the valley weights so that a positive ``t`` lowers the ones count, so a positive disparity (too many ones) calls for a larger ``t``.

A step in which a codeword of the fixed set has not reported when its decode timer fires has no metric and no disparity. It is never the running minimum, the base of a fit, a bracket end, a secant point or a flanking point, and a steering read without a metric ends steering. The lowest metric so far is taken over the steps that have one, the earliest on a tie, and it can restart at the start of the search (see Steering). Only when no step of the job has a metric is the job's first recorded step the base, with its disparity taken as zero.

A step is saturated when its metric is at least ``VALLEY_SAT.threshold * n``, where ``n`` is the number of codewords in the job's fixed set (1 to 4).

Search line and rounding
~~~~~~~~~~~~~~~~~~~~~~~~

A point of the search line is a shift ``t``, a signed number in units of the valley shift with 4 fraction bits (steps of 1/16). Every shift that the search produces lies within -2048 to +2047.9375. The valley weight ``w_L`` of level ``L`` is a signed 7-bit field of the level map with 3 fraction bits (1/8 DAC step per unit of ``t``, -8 to +7.875). A point measured from an origin ``O`` reads level ``L`` of the page type at ``O_L + round(t * w_L)``. The product is formed at full precision (7 fraction bits) and rounded once, to the nearest DAC step with halves away from zero. The result is clamped to the level's legal range, and a read made with a clamped level sets the completion's clamp bit, as a clamped table value does. Levels of other page types are not read and keep the origin's values.

The probe spacing ``s`` is ``VALLEY_CFG.spacing`` (0 taken as 1) in units of ``t``. The first jump ``J1`` and the largest jump ``JM`` are ``VALLEY_CFG`` fields in spacings (0 taken as 1). A move of steering never exceeds ``JM * s``, and the first move is ``min(J1, JM) * s``.

Steering
~~~~~~~~

Steering starts at a step ``S``, the point ``t = 0`` with origin ``S``, which is chosen once when the search starts:

* When the last step of the job before the search is a table step with a metric, and every step of the job that has a metric is saturated, ``S`` is that last table step. The lowest metric so far then restarts at ``S``: from the start of the search on it is taken over ``S`` and the later steps only. The steps before ``S`` therefore take no part in the base of the fit or the fallback estimate.
* Otherwise ``S`` is the step with the lowest metric so far, taken over every step of the job. This is the case when no table step was read (``STEP_BUDGET`` is 0 or the page type's table is empty), when the last table step has no metric, and when a step with a metric is below the threshold.

The first rule relies on the order of the retry tables (see Table banks). A ladder that is saturated at every step has left the valley beyond its last table step, while the lowest of several saturated metrics says little about where the valley lies. The choice of ``S`` does not depend on ``VALLEY_CFG.steer`` or on the disparity of ``S``.

Steering runs when ``VALLEY_CFG.steer`` is not zero, ``S`` has a metric, ``S`` is saturated and the disparity of ``S`` is not zero. Otherwise the search goes straight to the fit. Steering reads are numbered from 1, and read ``k`` is at the point ``t_k`` with origin ``S``. The point ``t_0 = 0`` is ``S`` itself.

The first move goes to ``t_1 = min(J1, JM) * s`` when the disparity of ``S`` is positive and to ``-min(J1, JM) * s`` when it is negative. After read ``k`` has reported, steering ends when any of these holds:

* read ``k`` has no metric;
* read ``k`` is not saturated;
* the disparity of read ``k`` is zero;
* ``k`` equals ``VALLEY_CFG.steer``;
* a bracket exists and its ends are 1/16 or less apart.

Otherwise the next point is found from the newest point ``(t, D) = (t_k, D_k)`` and the one measured before it ``(t', D') = (t_(k-1), D_(k-1))``, as follows. All quantities are exact integers in units of 1/16, and ``M = 16 * JM * s`` is the largest move in those units.

1. When ``D = D'`` or ``|D * (t - t')| >= M * |D - D'|``, the candidate is ``t + M`` for a positive ``D`` and ``t - M`` for a negative ``D``, and nothing is divided.
2. Otherwise the candidate is ``t - q`` with ``q = D * (t - t') / (D - D')`` rounded to the nearest 1/16, halves away from zero. Then ``|q| <= M``.
3. The bracket exists once two measured points of the search have disparities of opposite sign. Its ends are the newest point with a positive disparity and the newest point with a negative disparity, among ``t_0`` to ``t_k``, and ``lo`` and ``hi`` are the smaller and the larger of their shifts. When a bracket exists and the candidate is at or below ``lo`` or at or above ``hi``, the next point is ``floor((lo + hi) / 2)`` to 1/16 instead, which lies strictly inside. Otherwise the candidate is the next point.

The next point's offsets are formed from ``S`` as above. When they equal, on every level of the page type, the offsets of read ``k`` (of ``S`` for the first move), the move changes no level and steering ends without that read. Otherwise read ``k + 1`` is made there.

Fit
~~~

The base ``B`` of the fit is the step with the lowest metric so far when steering ends (table steps, ``S`` and steering reads included, from ``S`` on where the lowest metric restarted at ``S``). It is ``S`` or a steering read, at shift ``t_B`` of the steering line (0 when steering did not run). The lower flanking point is the measured steering point (``S`` included) with the largest shift below ``t_B``, and the upper flanking point the one with the smallest shift above ``t_B``. Of several such points at one shift, the earliest measured is the flank. Points at ``t_B`` itself flank neither side. Probes sit at whole multiples of the spacing around the base, the probe at position ``p`` reading at the point ``p * s`` with origin ``B``. The position ``p = 0`` is ``B`` itself, whose metric is known.

The first probe goes to the side of the flanking point with the lower metric: to ``p = -1`` for the lower flank and ``p = +1`` for the upper. With only one flanking point it goes to that side. With none, or with equal flanking metrics, it goes to ``p = +1`` when the disparity of ``B`` is positive and to ``p = -1`` otherwise.

After each probe, the measured position with the lowest metric (the earlier one on a tie, the base before any probe) is the centre ``c``. A probe without a metric is read, so its position is never probed again, but it has no metric and is never the centre. While the centre lacks a read neighbour at ``c - 1`` or ``c + 1`` and probes remain (``VALLEY_CFG.probes``, clamped to 3 to 5), the next probe goes to the missing neighbour. Only one neighbour can be missing, because the first probe is a neighbour of the base and each new centre is a probe next to a read position. The search ends when the centre has both neighbours or the probes run out.

With metrics ``m-``, ``m0`` and ``m+`` at the centre and its two neighbours, the curvature is ``m- - 2 m0 + m+``. When both neighbours have a metric and the curvature is positive, the estimate is the shift ``t* = c s + s (m- - m+) / (2 (m- - 2 m0 + m+))``, computed with 4 fraction bits and rounded to the nearest 1/16 (halves away from zero), and it reads at the point ``t*`` with origin ``B``. Otherwise (a missing neighbour, a neighbour without a metric, or a curvature of zero or less) the fit is degenerate and the estimate is the offsets of the step with the lowest metric so far, table steps, steering reads and probes included (the earliest on a tie, and from ``S`` on where the lowest metric restarted at ``S``), clamped to the legal range.

End of the search
~~~~~~~~~~~~~~~~~

A pass before the estimate does not end the search. A codeword that passes at a steering read, a probe or the estimate is decoded syndrome-only from then on, and the search goes on to its estimate also once every codeword has passed. The block then reads at the estimate. It does so also when the estimate equals, on the page type's levels, the offsets of a step already read, such as ``B``, a probe or the step with the lowest metric so far.

When a codeword of the job still fails once the read at the estimate has ended (it has not passed, also where its decode timed out), the block reads the same offsets a second time (the repeat). Near the floor of the valley the hard decoder is close to its limit, so a codeword can fail one read and pass the next on read noise alone. The repeat is read exactly once per job. It is taken straight from the offsets of the read at the estimate, so the job does not wait for the tracker and the tracker proposes nothing after the estimate. The repeat reads the estimate's offsets as they were clamped and adds no clamp of its own. A step at the estimate that ends with an op error or op timeout, that is aborted or that passes its deadline ends the job as any step does and is not repeated, with the exception below for a job whose codewords have all passed. A step at the estimate or a repeat that a die-invalidate makes the block repeat (see Ordering and races) is read again at the same offsets, and that read takes its place, so the repeat still follows the estimate once.

A job whose codewords have all passed once the read at the estimate, or its repeat, has ended completes OK with method 3 (valley) and updates the cache with the estimate's offsets, wherever its last failing codeword passed. Its table step field gives its last table step, and its read count includes every read of the search. When a codeword still fails after the repeat, the job goes on to soft read where built, then to XOR recovery where built, and else completes UNCORRECTABLE.

Once every codeword of a job has passed, the rest of its search serves the cache update alone, so the data does not wait on a fault of that search:

* a step of the search that ends with an op error or an op timeout ends the search, and the job completes OK with method 3 and sends no cache update, also for a step that its die's going out of service ends;
* the job's deadline does the same when it passes before the read at the estimate has ended, also while the job waits for the tracker's next point and before any step of the search has run (the method is then 3 as well);
* an abort completes the job ABORTED, as in any stage;
* a die-invalidate repeats the step as in any stage, and an erased or program-interrupted page ends the job as any step does.

Such a job reports every codeword in its pass mask.

Every steering read, probe, read at the estimate and repeat is a step of the valley stage with its own record. ``STEP_BUDGET`` limits the table steps only. The time budget covers the whole ladder, so a job whose time budget runs out completes DEADLINE in any stage, unless its codewords have all passed (see above). A job that waits for the tracker's next point holds no die, slot or engine, so an abort or deadline completes it at once, and the point that the tracker proposes later is dropped.

Soft read
---------

A job whose codewords still fail after valley search takes one soft slot per failing codeword, all or none, in request order. The block has 8 slots. The soft die step is an optional SET_OFFSETS to the offsets of the job's last hard read (the estimate, where valley search ran), then for each of ``SOFT_CFG.senses`` senses a SENSE at sense delta ``s`` (sense delta table) and one DATA_OUT per failing codeword with destination soft slot, naming the slot, its generation, the step and the sense index. The channel returns each such DATA_OUT's data as one ``s_sense`` packet of ``CW_BITS / 256`` beats, beat ``j`` carrying cells ``256j`` to ``256j + 255`` (cell ``i`` in bit ``i mod 256``), a one meaning the cell read as one at that sense.

Bin ``b`` of a cell is the number of its senses that read one. When every sense of a slot is in, the slot is read out on ``m_llr``: ``CW_BITS / 64`` beats, cell ``i`` in bits ``[4(i mod 64)+3 : 4(i mod 64)]`` of beat ``i / 64``, each the signed 4-bit LLR table entry of the job's bank for its page type and bin. A positive LLR favours zero. TUSER carries the decode id, the decode deadline (``usec_count`` when the slot's last sense completed, plus ``DEC_DEADLINE``) and the buffer address of the codeword. The soft decoder obeys the deadline rule of the integration rules.

A packet whose slot generation is not the slot's current one, or whose slot is free, is consumed and dropped, and ``STALE_SENSE`` counts. A bad packet (one of the wrong length, or one whose sense index repeats or is out of range, see Sense packets) marks the slot failed, raises a sense-error event, and the codeword counts as failed for the soft step.

After a trusted soft pass of every failing codeword, and with ``SOFT_CFG.refine`` set, the block reads each decoded codeword back over ``m_axi``, counts per bin the cells ``n_b`` and the decoded ones ``k_b``, and blends an estimate into the LLR table of the job's bank as described under Refinement below. The job completes once refinement has finished, or after ``SOFT_CFG.refine_timeout`` µs, when refinement is dropped. A job that is aborted or passes its deadline while it waits for slots or refines frees its slots at once. A soft step that does not go on to refinement releases its slots when it ends, or when its drain starts where it drains (see Readout).

Slots
~~~~~

The block has 8 slots, each with a 4-bit generation that is 0 after reset. A job waits in a list with room for every context until enough slots are free, and the oldest job is served first, so a later job never overtakes a waiting one. Its codewords take the lowest-numbered free slots in codeword order. The number of senses is ``SOFT_CFG.senses`` when the slots are granted (0 taken as 1, above 5 as 5), and the policy must use the same value for the die step. A slot's generation steps whenever the slot is freed: on RELEASE, at the end of refinement, at a refinement timeout, and when the job that holds it asks for slots again to repeat its soft step after a die-invalidate.

Sense packets
~~~~~~~~~~~~~

A packet is taken when its slot is granted, its slot generation matches and the slot still waits for senses. Any other packet is dropped and counted in ``STALE_SENSE``, including a packet for a slot that already has all its senses. A dropped packet counts only in ``STALE_SENSE``, at its first beat, whatever its length. The first packet that a slot takes after its grant writes the slot's bins, whatever its sense index, and every later packet adds to them. The bins therefore never hold a sense of the slot's previous owner. A slot has all its senses after ``SOFT_CFG.senses`` taken packets, bad ones included.

Every job releases its slots no later than its completion on ``m_cpl``, so a packet that arrives after that completion counts in ``STALE_SENSE``. A job stopped by an abort, its deadline, an op timeout or its decode timer releases them no earlier than that stop, and a packet that arrives while the job is being stopped may be taken or dropped.

A taken packet is bad when any of these holds:

- Its length is wrong (TLAST early or late).
- An earlier taken packet of the same grant carried its sense index.
- Its sense index is at or above the grant's number of senses.

A bad packet counts once in ``BAD_SENSE``, even when it is bad in more than one way. It raises the sense-error interrupt and event, with its count, at the beat that makes it bad (the first beat for a sense index, an early TLAST, or the last beat of the length without TLAST). At the packet's TLAST it marks the slot failed and counts as one of the slot's senses. The job then goes on as for any failed slot. A failed slot is neither read out nor refined, so what its bins hold does not matter.

Readout
~~~~~~~

The READOUT event is raised when the last slot of the job has all its senses. Its deadline is that slot's decode deadline, and ``sfev_failed`` marks the codewords whose slot got a bad packet. Slots that did not fail are read out one codeword after another, round robin among the slots that are ready, at one beat per cycle while ``m_llr`` is ready. A codeword's LLRs come from the table as it stood when its readout started, so a refinement that writes the table while a packet is on its way shows only in later packets. The LLR table entries of bins 6 and 7 are never used.

The soft step's decode timer is armed when its die step ends with every SENSE and DATA_OUT status OK and READOUT has not yet arrived, against the decode deadline of the step's last DATA_OUT. READOUT then re-arms it against READOUT's deadline, and a timeout of the earlier arming is ignored from then on. If the timer expires before READOUT, every codeword not yet received counts as failed, as if its soft decode had failed, and the slots are released at once. A slot that had all its senses before the release may still be on ``m_llr`` or with the soft decoder, and its decode deadline is at most the release time plus the drain span (see ``DEC_DEADLINE`` under Registers). The timer is therefore armed once more as a drain, against ``usec_count`` at the release plus the drain span plus 2 µs, and it expires 2 µs after that, as any decode timer does. The 2 µs added to the deadline cover the cycles between the arming and the release at any ``USEC_DIV``. A soft result or READOUT that arrives during the drain is ignored and not counted in ``STALE_DECODE``. When the drain expires, the job goes on to XOR recovery, or completes UNCORRECTABLE where XOR recovery is not built. A channel that drops the sense packets while its op status returns OK therefore costs two decode timeouts and 2 µs, and not the job's time budget.

A soft step whose every codeword has reported or failed ends once the status of its last DATA_OUT has also returned. A soft step whose timer armed by READOUT expires ends there, whether or not that status has returned, and a status or op timeout that arrives later acts on the die alone.

A soft step whose die step ends with an op error, an op timeout or a die-invalidate before READOUT releases its slots at once. When no DATA_OUT of the step went out, the step ends there. Otherwise a slot that had all its senses may already be on ``m_llr`` or with the soft decoder, so the timer is armed as a drain, exactly as after a decode timeout before READOUT, and the step ends when the drain expires. A soft result or READOUT that arrives before then is ignored and not counted in ``STALE_DECODE``. A soft step whose die step ends so after READOUT ends as any soft step does, once every codeword has reported or failed or at the timer armed by READOUT, and releases its slots then. Either way, after an op error or an op timeout the job completes OP_ERROR or OP_TIMEOUT, and after an abort or a deadline that arrived before the step ended it completes ABORTED or DEADLINE.

After a die-invalidate the soft step is discarded and repeated at the same offsets under a new step number. The job asks for slots again and waits in the slot list behind the requests already there. At its grant the soft die step runs again, beginning with a SET_OFFSETS because every level of the die is unknown. The repeat is not counted again in ``COUNTER 22``, and it counts in the read count as any die step that sends an op.

An abort or deadline that meets a soft step after its die step has ended does not end the step. A slot is read out as soon as its own senses are in, and READOUT can reach the policy after the stop, so a soft decode of the job may already be under way when the stop arrives. The step ends as it would without the stop: at READOUT or a soft result once every codeword has reported or failed, at the timer armed by READOUT, or at the end of the drain that follows the timer armed by the die step when READOUT does not come before it. The job then completes ABORTED or DEADLINE, and its slots are released if the drain has not already released them. Sense packets that arrive before the step ends are taken as usual. A READOUT after the stop re-arms the timer against its own deadline, which counts from the last sense, so the job can complete up to one more decode timeout after the die step's timer would have expired.

A RELEASE frees the job's slots and steps their generations at once. A codeword whose readout has started still leaves complete with its TLAST, because beats on ``m_llr`` cannot be withdrawn, and its slot is free again once its last line is read. A slot released before its readout started is not read out. A soft result of a packet that went out before the release arrives while the job drains and is ignored (see above).

Refinement
~~~~~~~~~~

A REFINE starts the job's refinement timer and queues the job for the refinement engine, which serves one job at a time. Waiting jobs are served in the order of their REFINE requests, oldest first, whatever slots they hold. The codewords refined are those set in ``sreq_pass`` whose slot did not fail, provided ``SOFT_CFG.refine`` was set when the REFINE arrived. A job without such a codeword frees its slots and raises RELEASED without a read.

Each refined codeword is read back from its buffer address, ``sreq_buf + i * CW_BITS / 8`` for codeword ``i``, in INCR bursts of 32-byte beats. A burst ends at the end of the codeword or at the next 4 KiB boundary, whichever comes first, so buffer addresses must be 32-byte aligned. Beat ``j`` carries cells ``256j`` to ``256j + 255`` with cell ``i`` in bit ``i mod 256``, a one meaning that the cell decoded as one.

For each bin ``b``, ``n_b`` counts the cells of all refined codewords of the job that lie in the bin, and ``k_b`` those of them that decoded as one. The block uses a base-2 logarithm with 8 fraction bits, ``L(x) = 256 e + T(f)``, where ``e`` is the position of the leading one of ``x``, ``f`` the six bits below it (zeros below bit 0) and ``T(f) = round(256 log2(1 + f / 64))``. The estimate of bin ``b`` is

``est_b = clamp(floor((L(n_b - k_b + 1) - L(k_b + 1) + 128) / 256), -8, 7)``

which approximates ``round(log2(n_b - k_b + 1) - log2(k_b + 1))``, one LLR unit being one bit of ``log2(P(0) / P(1))``. The entry of the job's bank and page type for bin ``b`` becomes ``floor((old_b + est_b + 1) / 2)``, and bins with ``n_b = 0`` keep their entry. The slots are then freed and RELEASED is raised.

An AXI error response ends the refinement without a table write. The bursts still in flight are drained, the slots freed and RELEASED raised. Each failing burst counts once in ``COUNTER 18`` and raises the AXI error interrupt, however many of its beats carry the error, and no bus-error event is queued.

A job is dropped at the first microsecond tick at which more than ``SOFT_CFG.refine_timeout`` µs have passed since its REFINE. Its slots are freed, ``REFINE_TIMEOUT`` counts, the refinement-timeout interrupt is raised and RELEASED follows. Bursts in flight drain (a burst already offered on the address channel stays offered until it is accepted), and the table is not written, unless its write of the eight bins had already begun, in which case that write completes. A RELEASE during refinement drops it in the same way, without RELEASED, without counting in ``REFINE_TIMEOUT`` and without the interrupt.

The engine takes one read beat per cycle and keeps ``rready`` high while any of its bursts is outstanding, issuing the next burst without waiting for the data of earlier ones. A full-size codeword (144 beats) is therefore read back in about 144 cycles plus the memory's latency, and a job of four such codewords is refined in about 620 cycles with a read latency of 20 cycles.

XOR recovery
------------

A job whose codewords still fail after soft read (or after valley search without the soft path) is rebuilt from its die stripe, when its die is in a stripe group. The stripe of die ``d`` is the group ``DIE_GROUP[d]`` and its member list. Every other member die of the group is read as a member job: same plane, block, wordline and page type, the job's failing codewords, background priority, and a buffer in the scratch region at ``XOR_SCRATCH + m * 4 * CW_BITS / 8`` for member context ``256 + m``. Member jobs run the normal ladder without soft read and XOR recovery and never appear on ``m_cpl``. The member list of a group includes the parity die, which the FTL writes so that the XOR of every member's codewords is zero.

Two stripes run at once, each over its own engine. The job's buffer is rebuilt over ``m_axi``: the first member to complete is copied into the job's buffer, every later member is read, XORed with the buffer and written back. Bursts never cross a 4 KiB boundary. A range of the buffer is not read again before the write response of its last write. The job completes OK with method 5 once every member is in. A member that does not complete OK, an AXI error response, an abort or a deadline stops new bursts and aborts the remaining members. The job then completes UNCORRECTABLE, BUS_ERROR, ABORTED or DEADLINE only after every AXI response and every member completion has returned. A die with no stripe group (``DIE_GROUP`` valid clear) or a group with fewer than two members completes UNCORRECTABLE without member reads.

``m_axi`` uses ID bit 3 to name the requester (0 soft refinement, 1 XOR). Every burst is INCR with 32-byte beats (``awsize`` and ``arsize`` 5) and full strobes.

Stripe members
~~~~~~~~~~~~~~

The members of a job are the valid entries of its group in the job's bank whose die differs from the job's die. The stripe is checked once an engine has taken the job, so the completion's method is 5 in every case below. The job completes UNCORRECTABLE without a member read or an AXI transfer when any of these holds:

* ``DIE_GROUP`` of the job's die is not valid;
* the group has fewer than two valid members, or no member on another die;
* a valid member names a die at or above ``DIE_COUNT``, because the job unit would drop its read;
* the job's buffer address is not a multiple of 32, because the rebuilt beats are written with full strobes;
* the failing codeword mask is empty.

The block keeps its own copy of both banks of ``DIE_GROUP`` and of the member lists, taken from the table writes. A member read is an ``s_req`` word of kind read with tag ``m`` (bits [7:0] of the member context), the host bit clear, the job's plane, block, wordline, page type and failing codewords, and the scratch buffer of its context. Its time budget field is zero and not used. A member job takes the job's own deadline instead of one computed from a budget, so a member can run exactly as long as the job it serves. A member sent after the job's deadline has passed is accepted and completes DEADLINE at the first visit of the deadline sweep, as any job does.

The 16 member contexts are shared by both engines and taken lowest free first. A context stays with its stripe until its completion has returned and, on success, until its scratch data has been read back over ``m_axi``, because the next member job of that context overwrites the same scratch buffer. When a stripe stops, a member context whose completion has returned is freed at the stop, whether or not its scratch data was read back. A stripe that needs more contexts than are free waits for them. A member whose completion carries any status other than OK counts as failed. A member that completes DEADLINE shows that the job's own deadline has passed, because both share it.

Bursts
~~~~~~

Members are taken in the order their completions return. For each failing codeword in ascending order, the job's buffer is cut at every 512-byte boundary of its own address, so a burst has at most 16 beats and never crosses 4 KiB. The scratch read of a piece is split once more at a 4 KiB boundary of the scratch address. The first member's pieces are read from scratch and written to the buffer. Every later piece reads scratch, then the buffer, and writes the XOR back. The buffer read of a piece waits for the write response of the same piece of the previous member.

Every XOR burst carries ID 8 and every refinement burst ID 0. The block relies on the AXI4 rule that responses of one ID return in issue order. An error response (SLVERR or DECERR) on any read beat or on a write response stops the stripe with BUS_ERROR. Each failing burst counts once in the AXI error counter, and each job stopped by a bus error raises one bus-error event.

Stops and answers
~~~~~~~~~~~~~~~~~

The first cause of a stop decides the status: the status carried by an ABORT request, BUS_ERROR for an AXI error response, DEADLINE for a member that completes DEADLINE, or UNCORRECTABLE for any other failed member or an unusable group. The stripe's outcome therefore follows the job's own deadline. A slow member that completes before that deadline leaves the stripe to finish normally, and once the deadline passes the job completes DEADLINE, whether the policy's deadline abort or a member's DEADLINE completion arrives first. After a stop no AXI burst starts and no member read is sent. A burst whose address was already sent is finished, and each member whose completion is still out gets one abort request. The block holds ``xcpl_ready`` low for a member context while an abort of that context is offered on ``mreq``, so an abort never names a context that has just been freed.

.. list-table::
   :header-rows: 1

   * - case
     - events on ``xev``
   * - job granted an engine
     - GRANT, then DONE when the stripe has ended
   * - ABORT of a job in the wait list
     - DONE with the ABORT's status, at once and without GRANT
   * - ABORT of a job in an engine
     - DONE with the ABORT's status after every member completion and AXI response
   * - ABORT that finds no job (it raced the job's DONE)
     - a second DONE with the ABORT's status, which the policy drops
   * - ABORT after the engine has raised its DONE
     - none, the DONE keeps its status

``xev_pass`` carries the failing codewords on DONE OK and zero otherwise. The XOR recoveries counter counts each stripe that passes the checks of its members and starts its member reads.

Shared AXI master
~~~~~~~~~~~~~~~~~

``m_axi`` is shared by refinement read-back (client 0) and XOR recovery (client 1). The master arbitrates AR and AW round robin between the clients and sends W beats in the order of the AW grants. As AXI4 allows, the first W beat of a burst can be accepted by the memory before the burst's AW, so a memory model must hold early W beats until their address arrives or keep ``m_axi_wready`` low until then. R and B are returned to the client named by bit 3 of their ID. Every channel passes through a register stage in each direction. No ready is raised during reset, and no valid is raised in the cycle after a reset cycle.

The codeword size must be a multiple of 256 bits and at least 4,096 bits, and ``CTX_COUNT`` a multiple of 16 and at least 32.

Health monitor
--------------

On every completion of a host job, the block is flagged for refresh when the job's read count is at or above the bank's depth threshold (0 disables it), or when the job hit with a lookup confidence at or below the confidence threshold and needed more than its first read. A filter of the 8 most recently flagged blocks drops repeats. A flag and every error event go into a 64-entry event queue, which firmware reads through ``EVENT_LO`` and ``EVENT_HI``.

The rules are applied as follows.

* Every completion handshake on ``m_cpl`` is seen, whatever its status. Background jobs are never flagged, but their error events are queued.
* The thresholds are those of the health table in the bank the job bound to at intake. Both thresholds read as 0 after reset until firmware loads the table.
* "Needed more than its first read" means a read count above 1, so unlike the cache rule it counts a first read repeated after a die-invalidate. The confidence is the one read at lookup, and a miss never meets the confidence rule.
* The filter is keyed on die and block. A flag enters the filter and pushes the oldest entry out. A repeat raises no event and is not counted.
* The clamp event (code 6) follows the completion's clamp bit, so a prediction clamp raises none (see Clamp of predicted reads).

.. list-table::
   :header-rows: 1

   * - event bits
     - field
   * - [3:0]
     - code: 1 refresh, 2 op timeout, 3 op error, 4 corrupt status, 5 cache parity error, 6 clamp, 7 untrusted pass, 8 uncorrectable, 9 sense error, 10 bus error
   * - [10:4]
     - die
   * - [24:11]
     - block (zero where the source has none)
   * - [33:25]
     - context (511 where the source has none)
   * - [37:34]
     - completion status
   * - [45:38]
     - read count
   * - [46]
     - die unknown: the source names no die, and die and block are zero
   * - [48:47]
     - zone of the cache entry (code 5 only, zero otherwise)

.. list-table::
   :header-rows: 1

   * - code
     - raised by
     - die, block, context
     - status, read count
   * - 1, 2, 3, 6, 7, 8
     - a completion (flag, status OP_TIMEOUT, status OP_ERROR, clamp bit, untrusted bit, status UNCORRECTABLE)
     - the job's
     - the completion's
   * - 4
     - a status dropped for its check byte
     - die unknown, 511
     - 0, 0
   * - 5
     - a cache parity error found by a lookup or by the update pipeline
     - the key's die and block, the lookup's context or 511
     - 0, 0
   * - 9
     - a bad soft-sense packet (wrong length, or sense index repeated or out of range)
     - the job's
     - 0, 0
   * - 10
     - an AXI error response during XOR recovery
     - the job's
     - 0, 0

A corrupt status has no field that can be trusted, so its event sets the die-unknown bit with die 0 and block 0. Firmware must not take such an event for die 0. Every other event has the die-unknown bit clear.

A parity error belongs to the key of the operation that found it, and its event carries that key's die, block and zone:

* a lookup gives its own key and context, and for an error in the neighbour's set the neighbour's key and the lookup's context;
* a cache update gives its key and context 511;
* an erase gives its die and block, the zone of the set being cleared and context 511;
* the clean-up of the ways that a lookup found failed gives the key whose set it cleans (the lookup's own key, or its neighbour's key when it cleans the neighbour's set) and context 511.

The failed way itself may hold another key, because its tag cannot be trusted. A lookup and the update pipeline that both find a parity error in one cycle raise two events and count once in ``COUNTER 10``.

A completion with status BUS_ERROR raises no event of its own, because its bus error was queued when the response arrived. Bits [63:49] are zero.

Events of one completion enter in code order. A push to a full queue is dropped, also in the cycle in which a read of ``EVENT_HI`` removes an event, ``EVENT_STATUS.overflow`` is set and stays set until written, and the overflow interrupt is raised.

The queue takes one event per cycle. Events wait for it in staging buffers: completion records in a buffer with one entry per context, up to 32 parity errors found by lookups in the zone's set, 32 found by lookups in the neighbour's set, 32 found by the update pipeline, 63 corrupt-status events, and 8 sense and 8 bus errors. An event lost because its staging buffer is full is treated as an overflow. Sources are served round-robin, so events of different sources may enter in another order than they were raised. ``COUNTER 19`` counts each cycle in which an event was lost, and ``COUNTER 20`` counts every flag that passed the filter, whether or not its event found room.

Erase notify (``s_erase``)
--------------------------

Bits [6:0] carry the die and [20:7] the block. An erase invalidates every entry of that block in the history cache and then bumps the block's generation. A lookup reads the generation together with the entry, so a lookup that still hits the erased entry reads the old generation, and its job's cache update is dropped (``UPDATE_DROP`` counts). ``s_erase_ready`` is low during reset and the cache sweep, and it does not depend on any valid in the same cycle.

Integration rules
-----------------

The block relies on its neighbours for the following. The testbench models obey them.

* The channel side buffers at least one descriptor per die. With at most one op outstanding per die, ``m_op`` is then never held by one stuck channel.
* A decoder never writes the buffer or reports a result after the DATA_OUT's decode deadline, compared with ``usec_count`` modulo 2^16, and reports only once its buffer write is visible on the buffer path. The block's decode timeout runs against the deadline that went out in the DATA_OUT and expires once ``usec_count`` is at or past that deadline plus 2 µs, so a job never completes while a write into its buffer can still land. A change of ``DEC_DEADLINE`` affects only DATA_OUTs issued after it.
* Every port, ``irq`` and ``usec_count`` included, is synchronous to ``clk``. ``irq`` is formed from register bits and is not a flop output, so a receiver on another clock registers it on ``clk`` first. A receiver of ``usec_count`` on another clock takes it through a crossing that keeps the count coherent, because the decode deadline rule compares against it.
* The FTL dispatcher, the channel sequencers, the decoders and the buffer path are reset with the block. Every tag is void after reset, and no completion is sent for a job that was live before it.
* Firmware that resets a die must write ``DIE_CMD`` invalidate for it before the block can receive the status of any op that ran after the die reset. The block cannot check this.
* Firmware releases a die that is out of service in this order: it makes the channel discard the op, reads that the die is out of service, and then writes ``DIE_CMD`` release. A release for a die in service is dropped.
* A group step that ends with an op error or timeout after a PLANE_READ went out and before its READ leaves a multi-plane operation unfinished on the die. The block sends no READ for it. The channel side ends that operation without reading before it runs the die's next op, which is then a SET_OFFSETS or RESTORE, because every level of the die is unknown. A die reset ends it as well.
* ``DEC_DEADLINE`` should be below ``OP_TIMEOUT``. The block does not depend on it.
* ``DEC_DEADLINE`` must be below 0x7FFC (32,764 µs). The block compares its decode timers with ``usec_count`` over half of the 2^16 range, so with a larger value, or a drain span held at one, a decode timer or drain would expire as soon as it is armed.

Registers
---------

All registers are 32 bits wide at the byte offsets below. Accesses take no wait states. APB accepts nothing during reset and works in the first cycle after it.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x52524D01
     -
   * - 0x004
     - BUILD
     - RO
     -
     - [15:0] ``DIE_COUNT``, [24] ``SOFT_EN``, [25] ``XOR_EN``
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] auto-restore
   * - 0x00C
     - BANK
     - RW
     - 0
     - read: [0] active bank, [1] shadow busy. Write [0] = 1 commits
   * - 0x010
     - STEP_BUDGET
     - RW
     - 8
     - [5:0] table steps per job
   * - 0x014
     - TIME_BUDGET
     - RW
     - 10000
     - [15:0] µs, used when the request gives 0
   * - 0x018
     - OP_TIMEOUT
     - RW
     - 200
     - [15:0] µs
   * - 0x01C
     - DEC_DEADLINE
     - RW
     - 100
     - [15:0] µs from DATA_OUT issue
   * - 0x020
     - TRUST
     - RW
     - 400
     - [11:0] corrected bits above which a pass is untrusted
   * - 0x024
     - ERASED_ONES
     - RW
     - 36800
     - [15:0]
   * - 0x028
     - PI_ONES
     - RW
     - 64
     - [15:0]
   * - 0x02C
     - SCHED
     - RW
     - 0x1008
     - [7:0] host grants in a row while background waits, [15:8] first-step aging bound in cycles
   * - 0x030
     - ZONE0
     - RW
     - 192
     - [9:0] first wordline of zone 1
   * - 0x034
     - ZONE1
     - RW
     - 384
     - [9:0] first wordline of zone 2
   * - 0x038
     - ZONE2
     - RW
     - 576
     - [9:0] first wordline of zone 3
   * - 0x03C
     - USEC_DIV
     - RW
     - 320
     - [9:0] clock cycles per microsecond
   * - 0x040
     - IRQ_STATUS
     - W1C
     - 0
     - [11:0] interrupt bits below
   * - 0x044
     - IRQ_ENABLE
     - RW
     - 0
     - [11:0] interrupt bits below
   * - 0x048
     - DIE_CMD
     - WO
     -
     - [6:0] die, [9:8] command: 1 invalidate, 2 restore, 3 release
   * - 0x04C
     - STATUS
     - RO
     - 0
     - reserved
   * - 0x050
     - SOFT_CFG
     - RW
     - 0x00320105
     - [2:0] senses per level, 1 to 5 (0 is taken as 1, above 5 as 5), [8] refine, [31:16] refinement timeout in µs
   * - 0x054
     - VALLEY_CFG
     - RW
     - 0x00000123
     - [2:0] probes, 3 to 5 (others are clamped to that range), [7:4] probe spacing in units of the shift ``t``, [8] enable, [14:12] steering reads, 0 to 7 (0 turns steering off), [19:16] first steering jump in spacings, [27:24] largest steering jump in spacings
   * - 0x058
     - XOR_SCRATCH_LO
     - RW
     - 0
     - [31:5] scratch region byte address, bits [31:5] (bits [4:0] read as zero)
   * - 0x05C
     - XOR_SCRATCH_HI
     - RW
     - 0
     - [15:0] scratch region byte address, bits [47:32]
   * - 0x060
     - VALLEY_SAT
     - RW
     - 0x0000FFFF
     - [15:0] saturation threshold of the valley search per codeword of the fixed set, in syndrome-weight units
   * - 0x064
     - VERSION
     - RO
     - 0x00000103
     - [15:8] major release, [7:0] minor release. This release is 1.3
   * - 0x068
     - WL_LAST
     - RW
     - 1023
     - [9:0] last wordline of zone 3
   * - 0x06C
     - INTERP_CFG
     - RW
     - 0x00000200
     - [0] enable wordline interpolation, [1] edge: extrapolate where the read's own side has no zone that pairs, [11:8] minimum confidence of both entries
   * - 0x070
     - EVENT_STATUS
     - RO, W1C on [16]
     - 0
     - [6:0] events queued, [16] overflow
   * - 0x074
     - EVENT_LO
     - RO
     - 0
     - bits [31:0] of the oldest event, 0 when the queue is empty
   * - 0x078
     - EVENT_HI
     - RO, read pops
     - 0
     - bits [63:32] of the oldest event, 0 when the queue is empty. The read removes the event
   * - 0x07C
     - TEMP_CFG
     - RW
     - 0x00001900
     - [0] enable temperature compensation, [15:8] ``T_ref``, the reference temperature in degrees C (signed 8 bits, 25 after reset)
   * - 0x080 + 4n
     - COUNTER n
     - RO, write clears
     - 0
     - 32-bit saturating event counters, n 0 to 28
   * - 0x100 + 4w
     - DIE_TEMP
     - RW
     - 25 per die
     - temperatures of dies 4w to 4w+3 in degrees C, signed 8 bits each in [7:0], [15:8], [23:16] and [31:24], w 0 to 31. Every die resets to 25, the reset value of ``T_ref``, so a word of four present dies reads 0x19191919 after reset
   * - 0x180
     - PLANE_CFG
     - RW
     - 0x00001000
     - [0] independent: the dies keep read offsets per plane, and ``s_req`` packets form multi-plane reads, [15:8] gap: cycles without a transfer on ``s_req`` that end a packet (0 acts as 1)

``irq`` is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set.

``SOFT_CFG``, ``VALLEY_CFG``, ``VALLEY_SAT``, ``WL_LAST``, ``INTERP_CFG``, ``TEMP_CFG`` and ``PLANE_CFG`` read back their fields as written and other bits as zero. ``ZONE0`` to ``ZONE2``, ``WL_LAST`` and ``INTERP_CFG`` take effect for requests as Wordline interpolation states, and ``TEMP_CFG`` and ``DIE_TEMP`` as Temperature compensation states. ``DIE_TEMP`` holds a byte for each of the ``DIE_COUNT`` dies. Writes take whole words like every other register, so firmware writes four dies' temperatures at once. A byte of a die at or above ``DIE_COUNT`` reads 0 and ignores writes, and a write to its word is accepted and writes the word's other bytes. The units see the senses and the probes clamped to their ranges, and a spacing or a steering jump of 0 as 1. The reset values leave steering off. These registers and ``XOR_SCRATCH`` stay readable and writable in builds without the soft path or XOR. A write to ``EVENT_STATUS`` is accepted, and a one in bit 16 clears the overflow flag unless an event is lost in the same cycle. Firmware reads ``EVENT_LO`` before ``EVENT_HI``, because the read of ``EVENT_HI`` removes the event. A read of ``EVENT_HI`` with the queue empty returns 0 and removes nothing.

.. list-table::
   :header-rows: 1

   * - interrupt bit
     - set by
   * - 0
     - duplicate tag
   * - 1
     - op timeout
   * - 2
     - corrupt status
   * - 3
     - cache parity error
   * - 4
     - op error
   * - 5
     - untrusted pass
   * - 6
     - bad request
   * - 7
     - an event entered the event queue
   * - 8
     - event queue overflow
   * - 9
     - sense error (a bad soft-sense packet)
   * - 10
     - AXI error response
   * - 11
     - refinement timeout

.. list-table::
   :header-rows: 1

   * - counter n
     - event
   * - 0
     - reads accepted
   * - 1
     - completions sent
   * - 2
     - duplicate tags
   * - 3
     - bad requests
   * - 4
     - stale status
   * - 5
     - corrupt status
   * - 6
     - op timeouts
   * - 7
     - op errors
   * - 8
     - stale decoder results
   * - 9
     - untrusted passes
   * - 10
     - cache parity errors
   * - 11
     - table steps handed to the scheduler with a clamped value, one count per step
   * - 12
     - cache hits
   * - 13
     - cache misses
   * - 14
     - dropped cache updates
   * - 15
     - stale sense packets
   * - 16
     - bad sense packets
   * - 17
     - refinement timeouts
   * - 18
     - AXI error responses
   * - 19
     - event queue overflows
   * - 20
     - blocks flagged for refresh
   * - 21
     - valley searches
   * - 22
     - soft reads
   * - 23
     - XOR recoveries
   * - 24
     - cache hits of XOR member reads
   * - 25
     - cache misses of XOR member reads
   * - 26
     - prediction clamps (see Clamp of predicted reads)
   * - 27
     - multi-plane operations, one per READ that follows a PLANE_READ (see Multi-plane reads)
   * - 28
     - reads of a packet taken singly (see Multi-plane reads)

Counters 12 and 13 count the lookups of host and background reads only, so they judge the cache as the FTL's reads see it. The lookups of XOR member reads count in 24 and 25 instead, which stay zero in builds without XOR recovery.

Counter 22 counts each job that enters its soft step, once, when its request for slots goes to the soft path. A job that is stopped while it waits for slots, or before its first SENSE, has therefore been counted. It stays zero in builds without the soft path.

A soft step's drain (see Readout) must outlast the decode deadline of every slot that had all its senses, and that deadline was formed with the ``DEC_DEADLINE`` in force at the slot's last sense. The drain therefore runs for the drain span, which is ``DEC_DEADLINE`` except after a write that lowers it. Such a write holds the span at its value just before the write (the larger of the old ``DEC_DEADLINE`` and any span already held) until ``usec_count`` reaches the write's microsecond plus that held value plus 1, modulo 2^16. ``usec_count`` reaches the end when it steps onto it after the write, so a held value of 0xFFFF, whose end is the write's own microsecond, holds the span for 2^16 µs. A later write that lowers ``DEC_DEADLINE`` again while the span is held takes the held value as its old value and sets a new end. A write that raises ``DEC_DEADLINE`` takes effect at once, and the span is the larger of the held value and ``DEC_DEADLINE`` while the hold lasts. The span is not readable. A reset ends the hold.

A write gets PSLVERR and has no effect in these cases:

* an unmapped or unaligned offset, or a read-only register;
* a PSTRB other than 0xF;
* a table write while the shadow bank still has bound jobs, including a job that binds in the same cycle;
* a commit while the shadow bank still has bound jobs;
* a ``DIE_CMD`` with command 0 or a die at or above ``DIE_COUNT``;
* a ``PLANE_CFG`` write while any context is live (a read accepted in the access cycle counts as live), any group slot is held, or any die has an op outstanding.

``PLANE_CFG`` describes the attached NAND, so it can change only while the block is idle. An accepted write takes effect in the cycle after its APB access, for intake and the scheduler together, so every read accepted after the access runs under the new value. A write that changes neither field is refused in the same cases.

A read of an unmapped or unaligned offset gets PSLVERR and reads 0. The offsets 0x0F4 to 0x0FC, 0x184 to 0x3FFC and 0x6000 to 0xFFFC are unmapped. The table window takes writes at every aligned offset from 0x4000 to 0x5FFF, and a write to an offset that no table uses is accepted and has no effect. Reads of the table window and of ``DIE_CMD`` return 0 without an error. An event that arrives in the same cycle as a write that clears its interrupt bit or its counter is kept.

Table banks
-----------

The tables exist in two banks. A job binds at intake to the active bank and uses it to the end. Firmware writes the shadow bank through the table window and then commits, which makes the shadow bank active for new jobs. The old bank becomes the shadow bank and can be written once its count of bound jobs reaches zero (``BANK.shadow_busy`` clear). Scalar registers take effect at the next decision that reads them. Tables are write-only and read back as 0.

Every unit that reads a table keeps its own copy of both banks and takes each write from a broadcast in the cycle after the APB access. A write therefore lands before a commit written in the next access can make its bank active.

.. list-table::
   :header-rows: 1

   * - offset
     - table
     - layout
   * - 0x4000 + pt * 0x400 + step * 0x10 + w * 4
     - retry steps, 48 per page type
     - levels 4w to 4w+3 of the step, signed 7 bits in [6:0], [14:8], [22:16], [30:24]
   * - 0x5000 + pt * 4
     - table length per page type
     - [5:0], 0 to 48
   * - 0x5040 + L * 4
     - level map, level L 0 to 14
     - [1:0] page type, [2] polarity, [14:8] legal minimum, [22:16] legal maximum (signed 7 bits), [30:24] valley weight (signed 7 bits with 3 fraction bits, in DAC steps per unit of ``t``)
   * - 0x5200 + t * 0x40 + s * 4
     - template t, byte slot s
     - slot word, below
   * - 0x5400 + t * 4
     - template length
     - [4:0], 0 to 16 slots
   * - 0x5500 + (pt * 8 + bin) * 4
     - LLR table
     - [3:0] signed LLR
   * - 0x5580 + s * 4
     - sense delta s, 0 to 4
     - [6:0] signed DAC steps
   * - 0x5600 + d * 4
     - stripe group of die d
     - [3:0] group, [8] valid
   * - 0x5800 + g * 0x40 + m * 4
     - group g, member m, 0 to 15
     - [6:0] die, [8] valid
   * - 0x5C00
     - health thresholds
     - [7:0] read-count depth (0 disables), [11:8] confidence
   * - 0x5D00 + L * 4
     - temperature coefficient, level L 0 to 14
     - [7:0] ``k_L``, signed, in 1/64 DAC step per degree (see Temperature compensation)
   * - 0x5E00 + s * 4
     - PLANE_READ template, byte slot s
     - slot word, below
   * - 0x5E40
     - PLANE_READ template length
     - [4:0], 0 to 16 slots

A value outside a level's legal range is clamped: a value below the legal minimum reads the minimum, and otherwise a value above the legal maximum reads the maximum. With the minimum above the maximum, a value below the minimum therefore reads the minimum and every other value the maximum. The rule holds for table values, valley reads and predicted reads alike.

Firmware orders each page type's retry steps by growing shift, so that every step lies further along the page type's retention shift from the defaults than the step before it. This is a rule for firmware, because the valley search takes the last table step that a job read as its furthest (see Valley search).

Templates 0 to 3 are SET_OFFSETS for page types 0 to 3, and templates 4, 5, 6 and 7 are READ, SENSE, DATA_OUT and RESTORE. The PLANE_READ template has its own offsets, because the template index range ends at 7. It is the queue command and address of one plane of a multi-plane read, so its address slots give its member's plane, block, wordline and page type. A RESTORE template names all 15 levels, which the block fills with zero. A RESTORE belongs to no job and expands the template of the bank that is active when it issues.

.. list-table::
   :header-rows: 1

   * - slot word bits
     - field
   * - [7:0]
     - value
   * - [10:8]
     - kind: 0 constant, 1 address byte, 2 level offset, 3 sense delta
   * - [11]
     - encoding: 0 two's complement, 1 sign and magnitude
   * - [14:12]
     - field width minus one
   * - [17:15]
     - left shift of the field in the byte

A constant slot sends its value. An address slot sends the byte that value[2:0] selects: 0 to 3 the bytes of the 28-bit row address from the low byte up (plane in bits [27:26], block in [25:12], wordline in [11:2] and page type in [1:0]), 4 and 5 the low and high bytes of the column address (first codeword of the op times ``CW_BITS / 8``), 6 the die's index on its channel (die / 16) and 7 the plane. A level slot sends the op's offset of level value[3:0], and a sense-delta slot the op's sense delta, each encoded in the field's width and shifted left. Two's complement keeps the low bits of the value. Sign and magnitude puts the sign in the field's top bit and saturates the magnitude at the field's maximum. Slots past the template's length are sent as zero. The column address counts from the first codeword set in either mask of the op. An op that carries no masks counts from the first codeword of its step's masks, and a RESTORE has column address 0. A RESTORE of the whole die has zero row and plane bytes. A RESTORE of one plane (``PLANE_CFG.independent`` set) has its plane in row address bits [27:26] and in the plane byte, and zero in the other row bits. The DATA_OUT fields of a second beat are zero on other ops.

Ordering and races
------------------

.. list-table::
   :header-rows: 1

   * - requests that meet
     - outcome
   * - a read whose tag is live
     - dropped and counted, the live job is untouched
   * - two jobs on one die
     - they run one after the other, host before background, in queue order within a queue. Each READ sees its own step's offsets
   * - a cache lookup and an update of one set in one cycle
     - the lookup sees the old or the new entry, both are correct
   * - a write to ``ZONE0`` to ``ZONE2``, ``WL_LAST`` or ``INTERP_CFG`` and a request
     - a request taken at ``s_req`` from the fourth cycle after the write's APB access cycle sees the new value, an earlier one the old. A request never mixes values from before and after a write. This holds for ``INTERP_CFG.edge`` as for the other fields
   * - a write to ``DIE_TEMP`` or ``TEMP_CFG`` and a request
     - as for ``ZONE0``: a request taken at ``s_req`` from the fourth cycle after the write's APB access cycle sees the new value, an earlier one the old, and a request never mixes values from before and after a write
   * - a write to ``DIE_TEMP`` or ``TEMP_CFG``, or a commit of a bank with new coefficients, while a job of that die is live
     - the job keeps the temperature term of its lookup for its first read, its read at the defaults and its cache update
   * - a change of ``T_ref``, ``TEMP_CFG.enable`` or the coefficients and the entries in the cache
     - the entries keep their values and are read under the new setting (see Temperature compensation)
   * - a commit and a job's clamp of its first read or its read at the defaults
     - the job clamps to the legal ranges of the bank it bound to at intake, whichever bank is active when its lookup runs
   * - a die-invalidate and a clamped or extrapolated first read, or a clamped read at the defaults
     - the read is repeated at the same clamped offsets and is not counted again in ``COUNTER 26``
   * - a lookup that reads the neighbour's set and an update of that set in one cycle
     - the lookup sees the old or the new neighbour entry, both are correct
   * - a change of the neighbour's entry between a job's lookup and its cache update
     - the update is as it would be without the change (see Wordline interpolation)
   * - an erase and a lookup of that block
     - the lookup may hit the old entry for up to 8 cycles after the erase handshake (more while updates are queued). Such a job's cache update is dropped
   * - an erase and a later update of a job that looked up the block before it
     - the update is dropped. Block generations are kept per hash of die and block in 2,048 slots, so an erase of another block in the same slot drops the update too
   * - an erase and a job of that block in flight
     - the job runs on and completes normally, but sends no cache update
   * - an abort and the job's completion
     - an abort that arrives after the completion was queued is dropped as stale. Otherwise the job completes ABORTED
   * - an abort of a job whose step waits for its die
     - the job completes ABORTED at once, whether the step is linked in a die queue, waiting to be linked or still in the policy's queue. The step is dropped and issues no op
   * - an abort of a job that waits for the valley tracker's next point
     - the job completes ABORTED at once. The point proposed later is dropped and issues no op
   * - an abort of a job that holds its die or waits for decodes
     - the step runs to its end and sends its remaining ops. The job completes ABORTED once the step's last status has returned or timed out and every decode it started has reported or timed out
   * - an abort of a job whose soft step waits for READOUT
     - the job completes ABORTED when the soft step ends (see Readout), because a slot can be on ``m_llr`` before READOUT. Sense packets are taken until then
   * - a soft step's decode timeout before READOUT while a slot of the job is on ``m_llr`` or with the soft decoder
     - the slots are released at once, and the job starts XOR recovery or completes only when the drain has expired (see Readout)
   * - a deadline in any phase
     - as an abort, with status DEADLINE
   * - a commit and running jobs
     - running jobs keep their bank. New jobs bind to the new one
   * - a table write to a shadow bank with bound jobs
     - PSLVERR, nothing written
   * - a die-invalidate while a job's step holds the die
     - every level becomes unknown and stays unknown when the status returns. The step ends TAINTED at the status of the op that is outstanding. An op of the step that was decided before the die-invalidate still goes out, and the step ends TAINTED at its status. With no op outstanding or decided, the step ends TAINTED at once and sends no further op. The step is discarded and repeated at the same offsets under a new step number. Decoder results of the discarded step are dropped without counting in ``STALE_DECODE``. A hard step whose DATA_OUT is outstanding is repeated once that DATA_OUT's decodes have reported or timed out. A soft step first releases its slots, drains where a DATA_OUT of the step went out, and asks for slots again (see Readout)
   * - a die-invalidate in the cycle the owner's last status releases the die
     - no job is tainted. The next job on the die issues SET_OFFSETS as usual
   * - a status after its op timed out
     - consumed, the die returns to service with every level unknown
   * - a ``DIE_CMD`` release in the cycle in which the sweep times out the die's op
     - the release is dropped, because the die is still in service when it is applied. The die goes out of service, and firmware must release it again once it has read that the die is out of service
   * - two reads of one packet on the same plane, or on different wordlines, page types, host bits or banks
     - the first to arrive is a member. The other is taken singly and counted in ``COUNTER 28``
   * - a commit between two reads of one packet
     - the reads bound to the other bank are taken singly, so no multi-plane operation mixes two banks' templates
   * - an abort of a member, or its deadline, while its group is open and not yet picked
     - the member completes at once. The group keeps its slot and its queue place until it closes. A later read of the packet joins it as a new member, and a group that closes with no member frees its slot
   * - an abort of a member, or its deadline, after its group is picked
     - the member stays in the group step and completes at its end, within the group member's bound
   * - an abort of a tag and a read of the same tag in one packet
     - the abort acts on the live job. The read is dropped as a duplicate while the tag is live, and it is never a member
   * - a die-invalidate before, between or after the DATA_OUTs of a group step
     - members whose DATA_OUT has not gone out end TAINTED and repeat as single reads. A member whose DATA_OUT is outstanding ends TAINTED at its status and repeats once that DATA_OUT's decodes have reported or timed out. Members whose DATA_OUT status returned OK have ended DONE
   * - an op error or timeout in a group step
     - every member whose DATA_OUT status has not returned OK ends with that error, and every plane of the die becomes unknown
   * - a member's first step and a group step that has already ended
     - the member runs its first step as a single read
   * - a ``PLANE_CFG`` write and a read in the same cycle
     - the write is refused with PSLVERR, and the read runs under the old value
   * - an XOR member read taken between two transfers of a packet
     - it is a single read and not a member. It is not a transfer on ``s_req``, so it does not end the packet, and the gap runs on through the cycles in which it is taken
   * - reset and anything
     - reset wins. Every job is dropped without a completion

Reset
-----

Every ready output is low from the first cycle in which ``rst_n`` is low, so no transfer is taken by logic that is being reset. A reset clears every job without a completion, marks every level of every plane of every die unknown, ends the packet in progress on ``s_req`` (the first transfer after reset starts a new packet), frees every group slot, clears the queues, counters, interrupt status and registers to their reset values, and starts the history cache sweep. No port accepts a transfer during reset. ``s_req`` and ``s_erase`` stay not ready until the sweep ends. ``s_opst``, ``s_hdec``, ``s_sdec`` (where the soft path is built) and APB accept in the first cycle after reset. Table contents other than the health thresholds, which read as 0, are undefined after reset and must be loaded again, which firmware does because it is reset with the block.
