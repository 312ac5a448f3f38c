Protocol model
==============

The die-op protocol keeps the tracker's copy of a die's read offsets equal to what the die holds whenever a READ or SENSE runs on it, through timeouts, op errors, late and corrupt status, aborts, firmware commands and resets. We check it with two Murphi models, run by rumur:

* ``dv/model/die_op.m`` follows the messages between the FTL, the policy, the die scheduler and tracker, the channel sequencer, the die and firmware. A message that a state does not expect is an error.
* ``dv/model/die_pipe.m`` follows the scheduler's issue pipeline and status intake cycle by cycle. It is needed because the pick reads the die's state in cycle 5 and the compare reads the tracker in cycle 6, while the outstanding-op record is written when the ``m_op`` beat is accepted (cycle 8 or later), and the status intake and the timeout sweep write the cycle after they read.

``make model`` compiles both with rumur, builds the C with ``cc -O2 -mcx16`` and runs them. It fails on any error, any cover point not hit, or a liveness failure. ``make model-variants`` runs the planted variants described below and fails unless each one produces its counterexample.

Message model
-------------

The model has one die, one level, two jobs and two offset values (0, the default, and 1). Each job is a context with a policy state and a scheduler step. The die holds a value and a page register. The channel has the one descriptor buffer per die that the integration rules require.

The scheduler and tracker follow the design:

* A job's step is [SET_OFFSETS], READ, DATA_OUT. Ops of the die run one at a time, and the choice between SET_OFFSETS and READ is taken at issue from the tracker.
* SET_OFFSETS marks the level unknown at issue and known with its value on OK status. An op error, an op timeout, reset and die-invalidate mark it unknown.
* After an op timeout the die is out of service. The step fails OP_TIMEOUT, queued jobs fail OP_TIMEOUT without an op, and nothing more is issued until the late status of exactly that op arrives (consumed, the level stays unknown) or firmware writes die-release.
* A die-invalidate while a job or RESTORE holds the die sets the taint bit. The step then ends TAINTED at its next op boundary and the level stays unknown. The policy re-issues the same offsets under a new step number.
* An abort or deadline sends a removal request. The scheduler answers REMOVED if the job is queued, and ALREADY_PICKED otherwise. ALREADY_PICKED is the model's name for the scheduler's NOT_QUEUED.
* RESTORE is a SET_OFFSETS of value 0 that takes the die like a step, issued on a firmware request or, when the die is idle with its queue empty, on a known non-zero level.
* Reset clears the block and the channel together and leaves the die's value as it was.

The environment can do anything the integration rules allow, in any order. The sequencer can stall forever, run an op and answer it later (before or after the block's timeout), answer failure (a SET_OFFSETS that fails before it ran can leave the die at either value), or send a status whose check byte fails. Firmware can reset the die to either value and then write die-invalidate, request a RESTORE, or release a die that is out of service. The FTL can send requests and aborts at any time, and reset can come at any time.

We argue that one level is enough. Every rule acts on each level on its own and in the same way, either on the levels of the op's page type or on all of them. A READ runs at wrong offsets only if some level ``L`` of its page type differs, and the issue check passed for ``L`` as for every level. Projecting a run onto ``L`` turns every op that does not write ``L`` into one that leaves it alone, which for the tracker is what a READ or DATA_OUT does, and an error or timeout of such an op still clears ``L``. The projection is therefore a run of the one-level model with the same failure. Two page types that share no level never meet on the tracker, so two jobs on one level is the case where they collide.

Cycle model
-----------

The cycle model keeps one die, one level, two jobs and two values, and the same environment except corrupt status and RESTORE. One rule is one clock. It takes the status handshake, a die-invalidate strobe, the sweep finding the op expired, ``m_op`` ready and one policy request as inputs, and writes every register from its value at the start of the cycle. The registers are the eligibility, pick, compare, field and ``m_op`` stages, the outstanding-op record, the tracker, the taint bit, the intake stage, the sweep stage and the queue.

* The die is eligible in cycle 4, picked in cycle 5 (the queue head is popped then), compared in cycle 6, and its beat is registered in cycle 8 and held until ``m_op`` is ready. The op record and timer start when the beat is accepted.
* A status is registered at its handshake and processed the next cycle. The sweep reads the record and writes the timeout the next cycle. A sweep that reads and writes in one cycle, as in the RTL, is covered as a special case.
* The only bypass is the stated one, by which a tracker write in the compare cycle is seen by the compare.
* The policy's requests reach the scheduler in order, one per cycle.

These cycle numbers are those of the issue pipeline when the models were written. The scheduler now picks in cycle 4, compares in cycle 5 and registers the op request in cycle 6 before the beat in cycle 8 (Microarchitecture, section First-op path), so the RTL has one stage more between the compare and the ``m_op`` beat than the cycle model. The cycle model has not been brought to that pipeline.

The model asked for three same-cycle priorities, which are part of the design and are switched on in the model:

* A timeout write yields to a status for the same op in the intake stage, and writes only if the op is still outstanding.
* A removal of the job that the pick or the out-of-service flush pops in the same cycle answers ALREADY_PICKED.
* A die-invalidate's unknown write wins over the intake's known write in the same cycle. The taint is set unless the step ends in that cycle.

Properties
----------

.. list-table::
   :header-rows: 1

   * - property
     - checked as
     - models
   * - data
     - a READ runs at the die's value for its step, unless firmware reset the die and the block had not been told when the op was decided (the die-invalidate was still pending at the compare, or the reset came later). Such a step must not be reported DONE. A DATA_OUT runs only after its own step's READ with no other op or die reset between.
     - both
   * - tracker
     - a known level equals the die's value, except while a die reset is not yet invalidated
     - both
   * - ownership
     - one owner at a time, no job both queued and owning, and no op of another job runs while a job owns the die
     - both
   * - order
     - one op outstanding per die and none in the issue pipeline beside it, no descriptor to a full channel buffer, scheduler events reach the policy only in states that expect them, and a job completes only when nothing of it is queued, owned or pending
     - both
   * - progress
     - rumur liveness. From every reachable state, once the FTL, firmware and sequencer stop, every job can still complete. SET_OFFSETS is never issued twice in one step without a die-invalidate between, which bounds a step at three ops per READ.
     - die_op
   * - progress
     - every live job is held somewhere (queued, owning, requested, or with an event pending)
     - die_pipe
   * - stale status
     - with the die out of service after a timeout, no status with a good check byte ever fails to match the outstanding op
     - die_op

Cover points check that the interesting cases are reached: late status, corrupt status, taint at a status and between ops, auto RESTORE, release with the op still in the channel, REMOVED, ALREADY_PICKED, a removal that meets the pop of its job in the same cycle, a step end before the removal answer, a timeout that yields to a status, and a stale status after a release.

Results
-------

Run with ``make model`` (rumur 2025.02.02 from Debian):

.. code-block:: none

   rumur --deadlock-detection off --output build/model/die_op.c dv/model/die_op.m
   cc -O2 -mcx16 -o build/model/die_op.run build/model/die_op.c -lpthread
   ./build/model/die_op.run

and likewise for ``die_pipe``.

.. list-table::
   :header-rows: 1

   * - model
     - states
     - rules fired
     - time, 8 threads
     - time, 2 threads
   * - die_op
     - 3,706,276
     - 25,192,851
     - 66 s
     - 104 s
   * - die_pipe
     - 2,316,798
     - 16,284,510
     - 20 s
     - 41 s

The machine is shared, so times vary by about 15% from run to run. Both pass with every cover point hit. In die_op the liveness pass, which is single-threaded, takes about 50 s of the time. ``make model-variants`` takes 51 s on eight threads. Six variants fail as planted and the seventh passes, as listed under Motivating cases.

Two larger runs were made by hand and are not in ``make model`` because they pass five minutes on two cores. die_op with soft steps (two SENSE and DATA_OUT pairs, the policy free to choose) reached 15,548,492 states in 306 s on eight threads with no error. An earlier die_pipe with the liveness property and the quiet latch reached 6,348,028 states in 205 s on eight threads with no error. Its liveness pass alone took about 160 s.

What the models leave out
-------------------------

* One die. Dies share nothing in the protocol but the picker and ``m_op``, which are bounded by the integration rule on channel buffers.
* The op sequence number is reduced to one value. With a timed-out op keeping the die, the channel only ever holds the outstanding op, and die_op checks that no stale status with a good check byte reaches the block. The generation is left out for the same reason.
* Soft steps run in die_op only by hand (above). A SENSE is checked at issue exactly like a READ.
* The background queue and host/background arbitration. They change which job is picked, and the model already picks either.
* Step budgets. The policy may go on or complete after any step, so any number of steps is covered.
* Decoders. A step that ends OP_TIMEOUT, OP_ERROR or TAINTED contributes no decode result, which the policy ensures by the step number.
* Time. Timeouts fire at any point while an op is outstanding.
* die_pipe leaves out corrupt status and RESTORE, which add no pipeline hazard that die_op does not cover, and checks progress as an invariant instead of the liveness property.
* The models answer every removal, REMOVED or ALREADY_PICKED, and die_pipe assumes that a job's enqueue and removal requests reach the scheduler in order. The scheduler's pending-removal bit, for a removal that overtakes its step's enqueue or arrives after its step ended, is not modelled.

What we had to decide
---------------------

* A taint ends the step at its next op boundary, which is the status of the outstanding op, or the next issue slot when none is outstanding. The step does not run to its end first.
* A late status under a taint, or of a timed-out op, leaves the level unknown. So does an OK that arrives for a SET_OFFSETS after a die-invalidate.
* Firmware's die reset and die-invalidate are two events. The firmware must write die-invalidate before the block can receive the status of any op that ran after the die reset (the die-invalidate ordering rule). This cannot be checked inside the block and goes into the integration rules.
* Firmware releases a die by first making the channel discard the op, then reading that the die is out of service, then writing die-release. No status can then arrive between the read and the write, so the release never meets a die that has already come back. A release for a die in service is dropped.
* A corrupt status leaves the die out of service after the timeout until firmware releases it, because the late status it waits for has already been dropped.
* The removal answer travels on the scheduler's event FIFO behind any step-end event of the job. ALREADY_PICKED means that the job is not queued, and the step end may come before or after it. The policy completes the job once it has both.
* Auto RESTORE fires only on a known non-zero level. An unknown level is left for the next step's SET_OFFSETS.
* A firmware RESTORE request waits while the die is out of service, and at most one is pending.

Findings
--------

* The design passes both models, with the three same-cycle priorities above added to the scheduler.
* With the die kept out of service after a timeout, the op sequence number is never needed to tell statuses apart in die_op. It still matters in the cycle model, where a status already on ``s_opst`` when the release is taken arrives after it and is dropped as stale, and it guards against a firmware that breaks the release order.
* The compare bypass is not needed for safety. Without it the compare can still issue a READ in the cycle of a die-invalidate, and the taint then ends the step as TAINTED. With it, the step issues a SET_OFFSETS instead and saves the round trip.
* The taint must cover the pick-to-accept window (cycles 5 to 8 and the ``m_op`` hold), not only the time an op is outstanding. A die reset during that window can leave the compare's decision stale.
* A die reset between a READ and its DATA_OUT empties the page register. Taint covers this case as well as the offsets.

Motivating cases
----------------

``make model-variants`` plants each design rule's absence through a model-only switch (a constant at the top of the model, true in the design) and checks that the model finds the counterexample. Traces are the shortest ones, from a single-thread run, in ``build/model/variants/``.

.. list-table::
   :header-rows: 1

   * - switch set false
     - error found
     - sequence
   * - die_op ``MODEL_OUT_OF_SERVICE`` (out of service after a timeout)
     - an op runs while another owner holds the die (7 steps)
     - J0 and J1 queued at value 0. J0 picked, SET_OFFSETS issued, the sequencer stalls, op timeout. The die is back in service, so J1 is picked, and J0's stuck SET_OFFSETS now runs on the die that J1 owns. If J1's first op is issued before that, the channel's one descriptor buffer is still full and ``m_op`` would be held for every die of the channel.
   * - die_op ``MODEL_TAINT`` (taint)
     - tracker agrees with the die (7 steps)
     - J0 at value 0. SET_OFFSETS issued and run. Firmware resets the die to 1 and writes die-invalidate. The SET_OFFSETS status OK then marks the level known at 0. With the tracker check removed, the next READ issues at 0 and runs at 1 (9 steps). In another trace, a die reset and die-invalidate between READ and DATA_OUT let the DATA_OUT run on an empty page register.
   * - die_op ``MODEL_INVALIDATE_ORDER`` (firmware rule)
     - step reported done after a READ at other offsets (13 steps)
     - J0 at value 0. SET_OFFSETS runs. Firmware resets the die to 1, and the status OK arrives before die-invalidate. READ issues at the known 0, runs at 1, and DATA_OUT completes the step as DONE before die-invalidate arrives.
   * - die_pipe ``SWEEP_YIELDS``
     - one op in flight (11 steps)
     - J0's SET_OFFSETS is accepted in model cycle 7 and answered with failure. The handshake and the sweep read fall in cycle 8. In cycle 9 the intake ends the step OP_ERROR and the timeout write ends it OP_TIMEOUT as well, leaving the die out of service with no op.
   * - die_pipe ``QUEUE_PORT_ORDER``
     - completion of a job the scheduler still holds (6 steps)
     - J0 queued on an idle die (eligible in cycle 2). The abort's removal request is taken in cycle 3, the pick cycle. The pick pops J0 and the removal answers REMOVED, so the policy completes J0 while it owns the die.
   * - die_pipe ``INVALIDATE_WINS``
     - tracker agrees with the die (13 steps)
     - J0's SET_OFFSETS at 0 runs, firmware resets the die to 1, and the OK status is handshaken in cycle 8. The die-invalidate strobe falls in cycle 9, the intake cycle. The intake's known write wins and the level stays known at 0.
   * - die_pipe ``COMPARE_BYPASS``
     - none, the variant passes
     - see Findings

Directed test cases
-------------------

Each case is written for the scheduler's unit testbench. Cycle numbers are relative to the first event named, and "the sweep reaches the die" means the timer sweep reads that die with its timer expired.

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
