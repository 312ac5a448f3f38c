Protocol model
==============

The die-op protocol keeps the tracker's copy of a die's read offsets equal to what the die holds whenever a READ, PLANE_READ or SENSE runs on it, through timeouts, op errors, late and corrupt status, aborts, firmware commands and resets. With ``PLANE_CFG.independent`` set it does so for each plane, and a multi-plane read runs as one group step for its members. We check it with two Murphi models, run by rumur:

* ``dv/model/die_op.m`` follows the messages between the FTL, intake, the policy, the die scheduler and tracker, the channel sequencer, the die, the decoders and firmware. A message that a state does not expect is an error.
* ``dv/model/die_pipe.m`` follows the scheduler's issue pipeline and status intake cycle by cycle. It is needed because the pick reads the die's state in cycle 5 and the compare reads the tracker in cycle 6, while the outstanding-op record is written when the ``m_op`` beat is accepted (cycle 8 or later), and the status intake and the timeout sweep write the cycle after they read. A group step adds a compare that checks one member a cycle and a group close that arrives beside the members' results.

``make model`` compiles both with rumur, builds the C with ``cc -O2 -mcx16`` and runs them. It fails on any error, any cover point not hit, or a liveness failure. ``MODEL_THREADS`` sets the threads of a run (0, the default, takes every core). ``make model-variants`` runs the planted variants described below and fails unless each one produces its counterexample.

Message model
-------------

The model has one die with two planes, one level, two offset values (0, the default, and 1) and three contexts. Contexts 0 and 1 read planes 0 and 1 and are the members of a multi-plane read. Context 2 is a single job on either plane. The die holds a value and a page register for each plane and notes the planes named by PLANE_READs. The channel has the one descriptor buffer per die that the integration rules require. The mode is chosen at the start of each run and then fixed, as ``PLANE_CFG`` cannot change while anything is live.

The scheduler and tracker follow the design:

* A single job's step is [SET_OFFSETS], READ, DATA_OUT on the plane of its request. Ops of the die run one at a time, and the choice between SET_OFFSETS and READ is taken at issue from the tracker's entry for that plane.
* The tracker keeps a known bit and a value for each plane. A SET_OFFSETS marks its plane unknown at issue and known with its value on OK status, or every plane in die-wide mode. An op error, an op timeout, reset and die-invalidate mark every plane unknown.
* Context 0's read opens a group and takes the one group slot. The group's own queue node is linked at once and the group is eligible while it has a member. Context 1's read joins it while it is open, with ``s_req_tlast`` (which closes it) or without. The packet's gap can close the group before context 1 arrives or after it has joined. Context 1 arriving after the group step has ended runs its first step as a single read.
* Once picked, the group holds the die. It checks its members in order and sends a SET_OFFSETS for each whose plane lacks the member's offsets. When the group is closed and every member is checked, it sends a PLANE_READ for member 0 and a READ for member 1 (a READ alone for a group of one), then a DATA_OUT for each member in order. Each member's step ends at its own DATA_OUT status.
* An op error or timeout in a group step ends the step of every member whose DATA_OUT status has not returned OK. A die-invalidate while the group holds the die sets the taint bit, and the step then ends TAINTED at its next op boundary for every member not yet done, who repeats at the same offsets as a single read.
* An abort or deadline of a member before the pick removes it and completes it at once, and the group keeps its slot and queue node. After the pick the member stays to the end of the group step. The slot is freed once the group is closed and its step has ended or no member is left.
* After an op timeout the die is out of service. The step fails OP_TIMEOUT, queued jobs and groups fail OP_TIMEOUT without an op, and nothing more is issued until the late status of exactly that op arrives (consumed, the planes stay unknown) or firmware writes die-release.
* An abort or deadline sends a removal request. The scheduler answers REMOVED if the job is queued, and ALREADY_PICKED otherwise. ALREADY_PICKED is the model's name for the scheduler's NOT_QUEUED.
* RESTORE is a SET_OFFSETS of value 0 that takes the die like a step. In per-plane mode it is one op per plane, issued on a firmware request for each plane not known to be zero, or, when the die is idle with its queue empty, for a plane with a known non-zero value. In die-wide mode it is one op for the die.
* Reset clears the block and the channel together and leaves the die's values as they were.

The environment can do anything the integration rules allow, in any order. The sequencer can stall forever, run an op and answer it later (before or after the block's timeout), answer failure (a SET_OFFSETS that fails before it ran can leave its planes at either value), or send a status whose check byte fails. Firmware can reset the die to either value and then write die-invalidate, request a RESTORE, or release a die that is out of service. The FTL can send each read and abort a member at any time, and reset can come at any time. A decoder can write a job's buffer from its DATA_OUT until the decode reports or passes its deadline.

We argue that one level is enough. Every rule acts on each level on its own and in the same way, either on the levels of the op's page type or on all of them. A READ runs at wrong offsets only if some level ``L`` of its page type differs, and the issue check passed for ``L`` as for every level. Projecting a run onto ``L`` turns every op that does not write ``L`` into one that leaves it alone, which for the tracker is what a READ or DATA_OUT does, and an error or timeout of such an op still clears ``L``. The projection is therefore a run of the one-level model with the same failure. The same argument holds for each plane's levels, and the group's members lie on different planes, so two planes and a group of two show every way in which a member's plane and the single job's plane meet.

Cycle model
-----------

The cycle model keeps one die with two planes, one level, two jobs and two values, and the same environment as the message model except corrupt status, RESTORE and the decoders. One rule is one clock. It takes the status handshake, a die-invalidate strobe, the sweep finding the op expired, ``m_op`` ready, one policy request and the group close as inputs, and writes every register from its value at the start of the cycle. The registers are the eligibility, pick, compare, field and ``m_op`` stages, the outstanding-op record, the tracker, the taint bit, the intake stage, the sweep stage, the queue and the group.

* The die is eligible in cycle 4, picked in cycle 5 (the queue head is popped then), compared in cycle 6, and its beat is registered in cycle 8 and held until ``m_op`` is ready. The op record and timer start when the beat is accepted.
* A status is registered at its handshake and processed the next cycle. The sweep reads the record and writes the timeout the next cycle. A sweep that reads and writes in one cycle, as in the RTL, is covered as a special case.
* The only bypass is the stated one, by which a tracker write in the compare cycle is seen by the compare.
* The policy's requests reach the scheduler in order, one per cycle.

In die-wide mode the two jobs are single reads as before. In per-plane mode they read planes 0 and 1 and send their first reads as one packet, so job 0's request opens the group and job 1's request joins it. A member's result and the close can fall in any cycle. The group's compare stays in cycle 6 while it checks one member a cycle, sends a SET_OFFSETS down the pipeline for a member whose plane lacks its offsets, and waits there for the second member and for the close. The PLANE_READ and READ are then sent on those checks, and the model asserts that the checked planes still hold their offsets unless the step is tainted.

These cycle numbers are those of the issue pipeline when the models were written. The scheduler now picks in cycle 4, compares in cycle 5 and registers the op request in cycle 6 before the beat in cycle 8 (Microarchitecture, section First-op path), so the RTL has one stage more between the compare and the ``m_op`` beat than the cycle model. The cycle model has not been brought to that pipeline.

The model needs five same-cycle priorities, which are part of the design and are switched on in the model. It asked for the first three and for the group's case of the second, and the design states the last two:

* A timeout write yields to a status for the same op in the intake stage, and writes only if the op is still outstanding.
* A removal of the job that the pick or the out-of-service flush pops in the same cycle answers ALREADY_PICKED. So does the removal of a member whose group the pick pops in that cycle.
* A die-invalidate's unknown write wins over the intake's known write in the same cycle. The taint is set unless the step ends in that cycle.
* A member's result is taken before a close of the same cycle.
* The taint bit is set by a die-invalidate in every cycle in which the group holds the die, also while nothing of it is in flight.

Properties
----------

.. list-table::
   :header-rows: 1

   * - property
     - checked as
     - models
   * - data
     - a READ runs at its plane's value for its step, and every plane noted by a PLANE_READ is read at its member's value when the READ runs, unless firmware reset the die and the block had not been told when the op was decided (the die-invalidate was still pending at the compare, or the reset came later). Such a step must not be reported DONE. A DATA_OUT runs only after a read of its own step into its plane's page register with no other op or die reset between.
     - both
   * - multi-plane operation
     - no op but a READ or another PLANE_READ runs on the die between a PLANE_READ and its READ while the PLANE_READ's step holds the die, and no two PLANE_READs name one plane. A PLANE_READ or READ is issued only on a plane that holds its member's offsets.
     - both
   * - tracker
     - a known plane equals the die's value on that plane, except while a die reset is not yet invalidated
     - both
   * - ownership
     - one owner at a time (a job, the group or a RESTORE), no job both queued and owning, and no op runs while another owner holds the die
     - both
   * - order
     - one op outstanding per die and none in the issue pipeline beside it, no descriptor to a full channel buffer, scheduler events reach the policy only in states that expect them, and a job completes only when nothing of it is queued, owned or pending
     - both
   * - step end
     - every step, and every member's part of a group step, ends exactly once. A job neither completes nor repeats its read while a decode of its last DATA_OUT can still write its buffer.
     - die_op
   * - group slot
     - no slot is freed twice, and no read joins or closes a freed slot
     - die_op
   * - progress
     - rumur liveness. From every reachable state, once the FTL, firmware and sequencer stop, every job can still complete. SET_OFFSETS is never issued twice for one step or member without a die-invalidate between.
     - die_op
   * - progress
     - every live job is held somewhere (queued, owning, in a queued or owning group, requested, or with an event pending)
     - die_pipe
   * - stale status
     - with the die out of service after a timeout, no status with a good check byte ever fails to match the outstanding op
     - die_op

Cover points check that the interesting cases are reached, among them late and corrupt status in a group step, a group tainted at a PLANE_READ status, at the first DATA_OUT status and while it waits for its close, an op error at the READ after a PLANE_READ, a member leaving an open and a closed group, a member joining a picked group or a group whose step has ended, a group closed with no member, a removal that meets the pick of its group, auto and firmware RESTORE of plane 1, and the channel ending a multi-plane operation whose step has ended.

Results
-------

Run with ``make model MODEL_THREADS=2`` (rumur 2025.02.02 from Debian):

.. code-block:: none

   rumur --deadlock-detection off --threads 2 --output build/model/die_op.c dv/model/die_op.m
   cc -O2 -mcx16 -o build/model/die_op.run build/model/die_op.c -lpthread
   ./build/model/die_op.run

and likewise for ``die_pipe``.

.. list-table::
   :header-rows: 1

   * - model
     - states
     - rules fired
     - time, 2 threads
   * - die_op
     - 4,904,860
     - 25,667,050
     - 155 s
   * - die_pipe
     - 5,378,192
     - 32,596,202
     - 137 s

The machine is shared, so times vary by about 15% from run to run. Both pass with every cover point hit. In die_op the liveness pass, which is single-threaded, takes about 55 s of the time. ``make model-variants`` takes 9 minutes on two threads. Every failing variant fails as planted and ``COMPARE_BYPASS`` passes, as listed under Motivating cases.

The first version of the group model, with every context free to send reads again and firmware free to reset the die and request RESTOREs at any time, explored 43 million states without finishing. The bounds listed under What the models leave out brought it under five minutes. An earlier die_pipe with the liveness property and the quiet latch reached 6,348,028 states in 205 s on eight threads with no error. Its liveness pass alone took about 160 s, so die_pipe checks progress as an invariant.

What the models leave out
-------------------------

* One die. Dies share nothing in the protocol but the picker and ``m_op``, which are bounded by the integration rule on channel buffers.
* Groups of two on planes 0 and 1, the member of plane 0 arriving first. A group of three or four adds more SET_OFFSETS and PLANE_READs of the same kind, and the rules that order them do not depend on the count. One group slot.
* Reads of a packet taken singly because they do not fit or no slot is free. They run as single jobs, which the single job stands for.
* In die_op, each context sends one read in a run, so one packet forms, and a member takes no step after its first but the repeat of a tainted one. Firmware resets the die once and requests RESTORE once. The single job is never aborted. In die-wide mode the packet is one single read of context 0, beside the single job.
* In die_pipe's per-plane runs, the two jobs send one packet and firmware resets the die once. No single job runs beside the group except a tainted member's repeat. The slot and its lifetime are left to die_op.
* A firmware die reset sets every plane to one value. The single job's SET_OFFSETS and the partial failure of a SET_OFFSETS make the planes differ.
* The op sequence number is reduced to one value. With a timed-out op keeping the die, the channel only ever holds the outstanding op, and die_op checks that no stale status with a good check byte reaches the block. The generation is left out for the same reason.
* Soft steps. A SENSE is checked at issue exactly like a READ.
* The background queue and host/background arbitration. They change which job is picked, and the model already picks either.
* Step budgets and the policy's later steps. A tainted step's repeat is the only step after the first.
* In die_op the policy takes each scheduler event as it is sent, and a decode reports or passes its deadline as late as it may, when the policy takes the step end. The policy's own latency only delays its next enqueue, which the model's free ordering of requests covers.
* Time. Timeouts fire at any point while an op is outstanding, and the completion bound of a group member is not checked.
* die_pipe leaves out corrupt status, RESTORE and the decoders, which add no pipeline hazard that die_op does not cover, and checks progress as an invariant instead of the liveness property.
* The models answer every removal, REMOVED or ALREADY_PICKED, and die_pipe assumes that a job's enqueue and removal requests reach the scheduler in order. The scheduler's pending-removal bit, for a removal that overtakes its step's enqueue or arrives after its step ended, is not modelled.

What we had to decide
---------------------

These points are not stated in the specification. The models hold them, and the specification should.

* A taint ends the step at its next op boundary, which is the status of the outstanding op, or the next issue slot when none is outstanding. The step does not run to its end first.
* A late status under a taint, or of a timed-out op, leaves the planes unknown. So does an OK that arrives for a SET_OFFSETS after a die-invalidate.
* Firmware's die reset and die-invalidate are two events. The firmware must write die-invalidate before the block can receive the status of any op that ran after the die reset (the die-invalidate ordering rule). This cannot be checked inside the block and goes into the integration rules.
* Firmware releases a die by first making the channel discard the op, then reading that the die is out of service, then writing die-release. No status can then arrive between the read and the write, so the release never meets a die that has already come back. A release for a die in service is dropped.
* A corrupt status leaves the die out of service after the timeout until firmware releases it, because the late status it waits for has already been dropped.
* The removal answer travels on the scheduler's event FIFO behind any step-end event of the job. ALREADY_PICKED means that the job is not queued, and the step end may come before or after it. The policy completes the job once it has both.
* Auto RESTORE fires only on a known non-zero level. An unknown level is left for the next step's SET_OFFSETS.
* A firmware RESTORE request waits while the die is out of service, and at most one is pending.
* A group step that ends before its last DATA_OUT status returns (op error, timeout, taint or the out-of-service flush) counts as ended for its slot. The slot is freed then if the group is closed, and at its close otherwise.
* The channel ends a multi-plane operation whose group step has ended before its READ ran, without reading, before it runs any other op on the die. This covers an op error or timeout after a PLANE_READ ran, a taint when the PLANE_READ ran after a die reset, and a reset. The next op on the die is then always a SET_OFFSETS or RESTORE, because every plane is unknown. The harness die model must accept that op once the PLANE_READ's step has ended by a failure, a timeout, a die reset or a reset of the block, all of which the testbench causes itself, and refuse it otherwise. A firmware die reset also ends the operation. The alternative is to keep the die out of service after such a step until firmware has reset the die.
* An open group whose members have all left holds the head of its die's queue until it closes. The pick does not look past it, so a job behind it waits for at most ``PLANE_CFG.gap`` cycles.
* A group whose members have all left becomes eligible again when a later read of its packet joins it.
* A die out of service fails a queued group as it fails a queued job. Every member ends OP_TIMEOUT without an op, the group's node leaves the queue, its step counts as ended, and a member that joins later runs as a single read.
* A member is checked once. When its SET_OFFSETS returns OK the issue stage moves on, and the PLANE_READs and the READ are sent on those checks. Only a die-invalidate can change the planes while the group holds the die, and it taints the step, so the checks still hold at the READ (checked in both models).
* The issue stage waits at the second place while the group is open and its member has not arrived, and checks that member when its result comes. A member is never skipped because it joined after the checks passed its place.
* A removal of a member in the cycle in which the pick pops its group answers ALREADY_PICKED, and the member stays in the group step.
* In per-plane mode a firmware RESTORE takes its planes from the tracker when the ``DIE_CMD`` write is taken. Each plane's RESTORE is then picked like a step, lowest plane first, and other owners may take the die between them. An auto RESTORE restores the lowest plane with a known non-zero level, one plane for each time the die is idle with its queues empty.
* Every step end after a DATA_OUT went out carries the data-out flag, for a member as for a single job, and the policy waits for that decode to report or pass its deadline before a repeat or a completion.

Findings
--------

* The design passes both models, with the five same-cycle priorities above added to the scheduler and with the channel ending a multi-plane operation whose step has ended.
* The specification leaves a die with a PLANE_READ and no READ after a group step ends early, and the next op is then a SET_OFFSETS that a die refuses (see Motivating cases, ``MODEL_ABANDON``). This is the one counterexample found against the specified rules.
* With the die kept out of service after a timeout, the op sequence number is never needed to tell statuses apart in die_op. It still matters in the cycle model, where a status already on ``s_opst`` when the release is taken arrives after it and is dropped as stale, and it guards against a firmware that breaks the release order.
* The compare bypass is not needed for safety. Without it the compare can still issue a READ in the cycle of a die-invalidate, and the taint then ends the step as TAINTED. With it, the step issues a SET_OFFSETS instead and saves the round trip.
* The taint must cover the pick-to-accept window (cycles 5 to 8 and the ``m_op`` hold), not only the time an op is outstanding. A die reset during that window can leave the compare's decision stale. For a group it must also cover the cycles in which the group holds the die with nothing in flight.
* A die reset between a READ and its DATA_OUT empties the page register. Taint covers this case as well as the offsets.
* The group's own queue node, the slot lifetime and the decode wait after a taint, which the design review asked for, each have a planted variant that fails.

Motivating cases
----------------

``make model-variants`` plants each design rule's absence through a model-only switch (a constant at the top of the model, true in the design) and checks that the model finds the counterexample. Traces are the shortest ones, from a single-thread run, in ``build/model/variants/``. Step counts leave out the start state. The traces of ``MODEL_TAINT``, ``MODEL_INVALIDATE_ORDER`` and the first three die_pipe variants run in die-wide mode, and the others in per-plane mode.

.. list-table::
   :header-rows: 1

   * - switch set false
     - error found
     - sequence
   * - die_op ``MODEL_OUT_OF_SERVICE`` (out of service after a timeout)
     - descriptor sent to a die whose channel buffer is still full (6 steps)
     - Per-plane mode. Firmware requests RESTORE of both planes. The RESTORE of plane 0 is issued and times out, and the die is back in service, so the RESTORE of plane 1 is picked and issued while the channel still holds the first. With a job in place of the second RESTORE, the stuck op can also run while that job owns the die.
   * - die_op ``MODEL_TAINT`` (taint)
     - tracker agrees with the die (7 steps)
     - A job's SET_OFFSETS at 0 runs. Firmware resets the die to 1 and writes die-invalidate. The SET_OFFSETS status OK then marks the plane known at 0.
   * - die_op ``MODEL_INVALIDATE_ORDER`` (firmware rule)
     - step reported done after a read at other offsets (12 steps)
     - A job's SET_OFFSETS runs. Firmware resets the die, and the status OK arrives before die-invalidate. The READ issues at the known value, runs at the new one, and the DATA_OUT completes the step as DONE before die-invalidate arrives.
   * - die_op ``MODEL_CHECK_ALL`` (the first PLANE_READ waits until every member is checked and set)
     - SET_OFFSETS runs between a PLANE_READ and its READ (11 steps)
     - Members 0 and 1 at value 0, the group closed by member 1's ``s_req_tlast``, every plane unknown. The group sends member 0's SET_OFFSETS, then its PLANE_READ, and only then checks member 1 and sends its SET_OFFSETS, which the die refuses.
   * - die_op ``MODEL_SLOT_LIFETIME`` (an open group keeps its slot when its last member leaves)
     - a read joins a freed group slot (4 steps)
     - Member 0 opens the group and is aborted before the pick. The slot is freed with the packet still open, and member 1 then joins it. A later close of the packet frees it a second time.
   * - die_op ``MODEL_GROUP_NODE`` (a group has a queue node of its own)
     - every live job is held somewhere (4 steps)
     - Member 0 opens the group and member 1 joins. Member 0 is aborted before the pick, and its removal unlinks the node that the group rides on, so member 1 is in no queue and never issues.
   * - die_op ``MODEL_TAINT_DEADLINE`` (a tainted member whose DATA_OUT went out waits for its decode)
     - read repeated while a decode of its last step can still write its buffer (13 steps)
     - A group of one member, closed by its gap. Its SET_OFFSETS and READ run. Firmware resets the die, the READ status returns OK and the DATA_OUT goes out. Die-invalidate taints the step, which ends TAINTED at the DATA_OUT status without the data-out flag, and the member repeats at once while its decode can still write.
   * - die_op ``MODEL_ABANDON`` (the channel ends a multi-plane operation whose step has ended)
     - SET_OFFSETS runs between a PLANE_READ and its READ (16 steps)
     - Members 0 and 1 in a closed group with the single job queued behind it on plane 0. Both members' SET_OFFSETS run, member 0's PLANE_READ runs and its status reports failure. Both members end OP_ERROR, every plane is unknown, and the single job's SET_OFFSETS reaches a die that still holds the PLANE_READ. This is the design as specified.
   * - die_pipe ``SWEEP_YIELDS``
     - one op in flight (11 steps)
     - J0's SET_OFFSETS is accepted in model cycle 7 and answered with failure. The handshake and the sweep read fall in cycle 8. In cycle 9 the intake ends the step OP_ERROR and the timeout write ends it OP_TIMEOUT as well, leaving the die out of service with no op.
   * - die_pipe ``QUEUE_PORT_ORDER``
     - completion of a job the scheduler still holds (6 steps)
     - J0 queued on an idle die (eligible in cycle 2). The abort's removal request is taken in cycle 3, the pick cycle. The pick pops J0 and the removal answers REMOVED, so the policy completes J0 while it owns the die.
   * - die_pipe ``INVALIDATE_WINS``
     - tracker agrees with the die (13 steps)
     - J0's SET_OFFSETS at 0 runs, firmware resets the die to 1, and the OK status is handshaken in cycle 8. The die-invalidate strobe falls in cycle 9, the intake cycle. The intake's known write wins and the level stays known at 0.
   * - die_pipe ``JOIN_BEFORE_CLOSE``
     - every live job is held somewhere (4 steps)
     - Job 0's request opens the group in model cycle 1. Job 1's result and the close fall in cycle 2. The close is taken first and shuts the group, so job 1 is neither a member nor queued.
   * - die_pipe ``READ_WAITS`` (the first PLANE_READ waits for the close and every member checked)
     - a member's plane lacks its offsets at its PLANE_READ or READ (28 steps)
     - Job 0's group is picked, its SET_OFFSETS runs and its check passes in model cycle 12. Job 1's result arrives in cycle 13, the cycle in which the compare passes the empty second place. The compare goes on to the reads with the group open, sends job 0's PLANE_READ, and reaches job 1's READ with job 1's plane never checked.
   * - die_pipe ``GROUP_TAINT`` (the taint bit covers the group step while nothing is in flight)
     - a member's plane lacks its offsets at its PLANE_READ or READ (18 steps)
     - Job 0's group of one has set and checked its plane and waits in the compare for its close, which comes in model cycle 15. Firmware has reset the die, and the die-invalidate strobe falls in cycle 16 with no op in flight, so no taint is set. The compare sends the READ in cycle 17 on a plane that is no longer known.
   * - die_pipe ``COMPARE_BYPASS``
     - none, the variant passes
     - see Findings

Directed test cases
-------------------

Each case is written for the scheduler's unit testbench, with ``PLANE_CFG.independent`` set from case 16 on unless a case says otherwise. Cycle numbers are relative to the first event named, and "the sweep reaches the die" means the timer sweep reads that die with its timer expired. A group is a packet of two reads of one page, on planes 0 and 1 of one die.

#. Stuck SET_OFFSETS, late status. Queue J0 (offsets A) and J1 (offsets 0) on an idle die. Stall the sequencer after it accepts J0's SET_OFFSETS until the op times out. Expect J0's step OP_TIMEOUT, J1 OP_TIMEOUT without an op, no descriptor to the die, and every level unknown. Queue J2. Expect J2 OP_TIMEOUT. Now run the stuck op and return its OK status. Expect it consumed, the die in service, and J3's first op a SET_OFFSETS.
#. Stuck op, firmware release. As case 1, but the sequencer drops the op. Write die-release. Expect the die in service and the next job to start with SET_OFFSETS.
#. Corrupt status. J0's SET_OFFSETS runs and its status carries a wrong check byte. Expect ``CORRUPT_STATUS`` counted, then OP_TIMEOUT and the die out of service until die-release.
#. Die reset under SET_OFFSETS. J0's SET_OFFSETS runs. The die is reset (the die model changes its offsets) and die-invalidate is written, then the status returns OK. Expect the step TAINTED, every level unknown, and the re-issued step to begin with SET_OFFSETS.
#. Die reset between READ and DATA_OUT. J0's READ returns OK. Reset the die and write die-invalidate before the DATA_OUT issues. Expect the step TAINTED with no DATA_OUT issued.
#. Die-invalidate ordering. J0's SET_OFFSETS runs and the die is reset, and the status OK returns before die-invalidate. The READ then issues and runs after the die reset. The testbench's firmware model holds the READ's status until die-invalidate is written. Expect TAINTED. The testbench checks the ordering rule on every die reset.
#. Status against the sweep. Return J0's op status so that its handshake falls in the cycle in which the sweep reaches the die. Repeat with the handshake two cycles before, one cycle before and one cycle after. Expect exactly one step event in every case. If it is OP_TIMEOUT, the status is consumed as the late status and the die is back in service. The die is never out of service with no op.
#. Removal in the pick cycle. Queue J0 on an idle die and time the removal request so that it is taken in J0's pick cycle. Expect ALREADY_PICKED, J0's step to run, and J0's completion after its step ends. Repeat with the removal one cycle earlier (expect REMOVED, the pick finds the queue empty, no op issued) and one cycle later.
#. Removal against the out-of-service flush. With the die out of service, queue J1 and time its removal for the cycle in which the flush pops it. Expect one OP_TIMEOUT event, no REMOVED, and exactly one completion.
#. Die-invalidate in the intake cycle. J0's SET_OFFSETS status OK is handshaken in cycle t. Write die-invalidate so that it lands in cycle t+1, when the status updates the tracker. Expect the level unknown afterwards and the step TAINTED. Repeat with the invalidate in cycle t and in cycle t+2.
#. Die-invalidate in the compare cycle. Time die-invalidate to land in the compare cycle of J0's READ (the level known and equal). Expect SET_OFFSETS to issue instead, and the step TAINTED at its status.
#. Step end before the removal answer. Send J0's removal request in the cycle after its last DATA_OUT status. Expect the DONE event and exactly one completion.
#. Die reset during the ``m_op`` hold. Hold ``m_op`` not ready with J0's READ registered. Reset the die and write die-invalidate. Release ``m_op``. Expect the step TAINTED at the READ's status.
#. Auto RESTORE against a new request. With auto-restore on, let J0 finish at a non-zero offset so that the die goes idle, and enqueue J1 in the cycle in which the die becomes eligible for RESTORE. Expect either RESTORE then J1, or J1 first, and in both cases J1's READ at its own offsets.
#. Reset mid-step. Reset with J0's READ outstanding and J1 queued. Expect no completion, every level unknown after reset, and the first op after reset a SET_OFFSETS.
#. Group step order. Send a group M0, M1 with different offsets, every plane unknown, M1 carrying ``s_req_tlast``. Expect SET_OFFSETS for M0's plane, SET_OFFSETS for M1's plane, PLANE_READ for M0, READ for M1, then DATA_OUT for M0 and for M1, with no SET_OFFSETS after the PLANE_READ. Repeat with M0's plane already holding M0's offsets (its SET_OFFSETS is left out) and with M1's plane holding M1's (M1's is left out).
#. Group step broken after its PLANE_READ. Queue a group M0, M1 and a single read J2 behind it. Return failure for M0's PLANE_READ after it ran. Expect OP_ERROR for M0 and M1, every plane unknown, and J2's first op a SET_OFFSETS that the testbench's die model accepts after ending the multi-plane operation without reading. Repeat with the PLANE_READ timing out and its late status OK, with the PLANE_READ released by firmware, with the READ failing before it ran, and with a die reset before the PLANE_READ runs and die-invalidate before its status (the group TAINTED). In every case expect J2's READ at J2's own offsets and no plane of M0 read into J2's step.
#. Member leaves an open group. With the die held by another job, send M0 without ``s_req_tlast`` and abort it. Expect M0 ABORTED at once, the slot still held and no ``grp_free`` pulse. Send M1 with ``s_req_tlast``. Expect M1 to join the slot, run as a group of one (SET_OFFSETS if needed, READ, DATA_OUT) once the die is free, and exactly one ``grp_free`` of the slot, at M1's DATA_OUT status. Send another packet and expect it in a slot that is free. Repeat with M0's deadline in place of the abort, and with the gap closing the packet before M1 (expect the slot freed once, at the close, and M1 a single read).
#. First member aborted while its group waits. With the die held by another job, send M0 and M1 (no ``s_req_tlast``) on die 3, then abort M0 and at once send a read with M0's tag on die 5. Expect M0 ABORTED, M1 to issue on die 3 as a group of one once the packet closes and the die is free, and the new read to issue on die 5 with no op of die 3's queue sent to die 5.
#. Die-invalidate around a group's DATA_OUTs. With decode deadlines set past the repeat, reset the die and write die-invalidate (a) with M0's DATA_OUT outstanding, (b) after M0's DATA_OUT status with M1's DATA_OUT outstanding, (c) before M0's DATA_OUT goes out. Expect in (a) M0 TAINTED with the data-out flag and its decode deadline, M0's repeat not issued before that deadline, and M1 TAINTED without the flag and repeated at once. Expect in (b) M0 DONE and M1 TAINTED with its deadline. Expect in (c) both TAINTED without the flag. No member completes while its decode can still write its buffer.
#. Per-plane RESTORE and a stuck op. With every plane unknown, write ``DIE_CMD`` restore. Stall the sequencer on the RESTORE of plane 0 until it times out. Expect the die out of service and no RESTORE of plane 1 on ``m_op`` until the late status of the first or a die-release. Then expect the RESTORE of plane 1.
#. Member result and close in one cycle. Time the close of a packet (its gap running out) so that it reaches the scheduler in the cycle of M1's result. Expect M1 a member and the group to send PLANE_READ for M0 and READ for M1. Repeat with the close one cycle before (M1 a single read) and one cycle after.
#. Member result while the issue stage passes its place. With M0's plane holding M0's offsets and the group picked, time M1's result for the cycle in which the issue stage has checked M0 and looks at the second place, and for the two cycles around it. Expect M1 checked (SET_OFFSETS for M1's plane if it lacks the offsets) before any PLANE_READ, and no PLANE_READ before the close.
#. Die-invalidate while a group waits. Let the group's checks pass with the group still open and nothing in flight. Reset the die and write die-invalidate, then close the packet. Expect the group TAINTED at once, no PLANE_READ or READ issued, and every member repeated as a single read starting with SET_OFFSETS. Repeat with the die-invalidate in the cycle of the close, in the compare cycle of M1's check and in the cycle in which the first PLANE_READ is compared (expect the PLANE_READ to go out and the step TAINTED at its status).
#. Removal in the pick cycle of a group. Queue a group on an idle die and time M0's removal request for the group's pick cycle. Expect ALREADY_PICKED and M0 to stay in the group step to its end. Repeat one cycle earlier (expect REMOVED and M0 gone from the group before the pick) and one cycle later.
