Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and who worked concrete cases through it. A second review of the plan added cases 18 to 22. A code review of the first RTL and harness added cases 23 to 26, and a review of the valley tracker and the soft path added cases 27 to 30. A code review of the landed soft path, health events and XOR member reads added cases 35, 36, 46 and 47, a review of the valley search with steering added cases 37 to 42, the sign-off flow added case 43, and the formal proofs found cases 44 and 45. A review of the change of the steering start added cases 48 to 50. A code review of the RTL before tape-out added cases 51 to 56, the tests written for it found case 57, and case 58 was found by working case 57 through the other ways a soft step ends. A read of the known weaknesses before release added cases 59 and 60. A review of the plan for wordline interpolation added cases 61 to 68, and its design added cases 69 to 71. A review of the plan for edge extrapolation and temperature compensation added cases 72 to 83. A review of the plan for multi-plane reads added cases 84 to 90. Tests at the ports of the release 1.3 tree added cases 91 and 92. Each finding below was fixed in the plan or in the specification, and the last column names the test or run that covers it. A row whose test does not exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - A job's last codeword passes and needs both a cache update and a completion, but an event dispatched only one action, so the update was lost or the job hung.
     - serious
     - One main action per event plus fixed side outputs. The cache update travels with the completion.
     - top test ``main_path`` (a recovered zone is read twice more and hits both times), policy unit test ``hit_pass`` (a passing hit sends its update). Confidence is not visible at the ports, and the cache unit test ``basic_hit`` checks that it counts up
   * - 2
     - LSB and MSB jobs of one zone recover at once, and whole-entry updates built from lookup-time copies overwrite each other.
     - serious
     - The update pipeline reads data copy B and merges only the job's page-type levels.
     - top test ``four_page_types``, cache unit test ``page_type_merge``
   * - 3
     - Healthy reads that miss and pass at the defaults fill ways with zero offsets and evict recovered zones.
     - serious
     - A default-offset pass after a miss allocates nothing.
     - cache unit test ``lookup_only_never_allocates``, policy unit test ``miss_pass_default``, warm-cache measurement ``warm_cache`` in ``make measure`` with ``warm_cache_short`` in ``make test``
   * - 4
     - A soft job with two failing codewords holds two slots, but each sense had one DATA_OUT naming one slot.
     - serious
     - One DATA_OUT per failing codeword after each SENSE, each naming its own slot.
     - scheduler unit test ``soft_step_1_2_4_codewords``, top tests ``soft_one_cw``, ``soft_two_cw`` and ``soft_four_cw``
   * - 5
     - Both stripe engines are busy, a third job asks for XOR, and the policy stalls so that the members cannot report. Soft slots and full queues did the same.
     - serious
     - The policy never blocks. Every path out of it and every return FIFO has room for every context. Grants come from wait lists.
     - policy and scheduler bound checkers (``a_step_queue_room``, ``a_rm_queue_room``, ``a_first_queue_room``, ``a_first_buffer_room`` and ``a_event_room``: output queues never full), top tests ``soft_slots`` and ``xor_engines`` (more soft and XOR jobs than slots and engines while ``m_cpl`` is held not ready)
   * - 6
     - A SET_OFFSETS times out and the next one goes out with the same id, so the late OK of the first is taken for the second.
     - serious
     - A per-die op sequence number in op ids and a step number in decode ids. A step ends only when its die step is done and its decodes have reported or timed out.
     - scheduler unit tests ``row6_late_ok_out_of_service`` and ``row6_late_ok_after_release``, top tests ``faults`` and ``late_decodes``
   * - 7
     - A decode outlives the decode timeout, the job completes, and the late decode writes the freed buffer.
     - serious
     - A decode deadline in every DATA_OUT, an integration rule on decoders, and a block decode timeout later than the deadline.
     - top test ``late_decodes`` (the decoder model enforces the deadline), job unit test ``decode_timeout_sent_deadline``
   * - 8
     - One channel stops accepting and its beat on ``m_op`` holds every other channel.
     - serious
     - One descriptor credit per die and an integration rule that the channel side buffers one descriptor per die.
     - scheduler unit test ``row8_stuck_channel``, top test ``stuck_channel``
   * - 9
     - A job far back in a die queue is aborted or passes its deadline, and the flag waits for its turn.
     - serious
     - Doubly linked die queues and removal from wait lists.
     - scheduler unit test ``unlink_head_middle_tail``, policy unit tests ``abort_queued_removed`` and ``deadline_queued``, top tests ``abort_deadline`` and ``deadlines`` (abort-to-completion and deadline-to-completion measured against the bound), ``soft_abort_*`` and ``soft_deadline_*`` (waiting for slots, sensing, reading out and refining), ``xor_abort`` and ``xor_deadline``, ``valley_interrupts``
   * - 10
     - XOR accumulates onto stale buffer contents, and a read of the accumulator passes the previous write.
     - serious
     - The first member is copied. A range is not read before the write response of its last write.
     - top test ``xor_rebuild`` (buffer pre-filled with garbage, memory model that serves reads ahead of earlier writes), XOR unit tests (``stripes`` checks that reads went ahead of earlier writes), AXI checker assertion ``a_read_after_write`` on reads of a range with a write outstanding
   * - 11
     - An AXI error completes an XOR job while members and bursts are live, and orphans count toward the next stripe.
     - serious
     - Complete only after every response and member has returned. A member context stays with its stripe until its completion has returned.
     - top tests ``xor_slverr`` and ``xor_decerr`` (an error response in mid-stripe, then the next stripe on that engine), XOR unit tests ``read SLVERR then the next stripe``, ``read DECERR then the next stripe`` and ``write SLVERR then the next stripe``
   * - 12
     - The tracker was compared before the pick, so a READ could go out at another job's offsets.
     - serious
     - SET_OFFSETS or READ is decided at issue from the tracker's current state.
     - scheduler unit test ``back_to_back_hits``, top test ``back_to_back_hits``, tracker assertion ``a_access_levels_known`` in the scheduler's bound checker
   * - 13
     - A hit to an idle die is picked behind other dies' two-beat ops and misses the 10-cycle bound.
     - serious
     - First steps go first at the picker with an aging bound. The header rides in TDEST and TUSER.
     - scheduler unit test ``row13_first_op_latency_loaded``, top test ``latency``
   * - 14
     - Ranking stale ways needs eight generation reads per update, so one update per cycle is impossible.
     - serious
     - Stale ways are not ranked. An erase invalidates the block's ways in its four zone sets.
     - cache unit test ``sustained_throughput`` (one lookup and one update per cycle with erases mixed in)
   * - 15
     - Passing codewords left the mask, so later probes summed fewer syndrome weights and the fit saw a false slope.
     - serious
     - Passed codewords are decoded syndrome-only from the first failed read on.
     - policy unit test ``one_cw_mid_ladder``, top tests ``valley_paths`` (a codeword that passes mid-search) and ``random_valley``
   * - 16
     - After a reset the FTL waits for completions of jobs that no longer exist.
     - minor
     - The dispatcher is reset with the block and every tag is void after reset.
     - top tests ``reset_traffic`` and ``first_cycle``
   * - 17
     - An 8-bit block generation wraps and revives an entry of an erased block.
     - minor
     - Covered by the fix to 14.
     - cache unit test ``generation_wrap`` (256 erases of one block, the old entry stays a miss)
   * - 18
     - After an op timeout the next descriptor for the stuck die waits on ``m_op`` behind the descriptor the channel still holds, and all channels stop.
     - serious
     - A timed-out die goes out of service until the late status of that op arrives or firmware releases it. Jobs for it complete OP_TIMEOUT without an op.
     - scheduler unit tests ``row8_stuck_channel`` and ``row6_late_ok_after_release``, top test ``stuck_channel``
   * - 19
     - An abort completes a job in the cycle the scheduler picks it, and the picked step's decode writes a buffer that the FTL has reused.
     - serious
     - Removal is a request that the scheduler answers REMOVED or NOT_QUEUED. The job completes at once only on REMOVED, otherwise when its step ends.
     - scheduler unit tests ``removal_step_in_policy_queue`` and ``removal_step_behind_first_steps``, policy unit tests ``abort_not_queued`` and ``abort_queued_removed``
   * - 20
     - The soft decoder receives no deadline, so a slow soft decode can write over data that XOR recovery rebuilt.
     - serious
     - ``m_llr`` TUSER carries the decode id, buffer address and deadline, and ``usec_count`` gives both decoders the block's time base.
     - top tests ``soft_late_decode`` and ``soft_missed_deadline`` (the decoder model keeps the deadline rule and the buffer is checked afterwards)
   * - 21
     - A die-invalidate during an outstanding SET_OFFSETS is undone by the returning OK, so a READ runs at the wrong offsets.
     - serious
     - The invalidate taints the die. Levels stay unknown when the status returns, and the step is discarded and repeated under a new step number.
     - scheduler unit tests ``invalidate_during_set`` and ``invalidate_at_release``, policy unit test ``tainted_step``, top test ``invalidate_outstanding``
   * - 22
     - Erases of unrelated blocks bump shared generation counters and make valid entries stale, so the warm-cache figure falls.
     - serious
     - Lookups do not compare generations. The erase's invalidation of its own block's ways makes entries stale, and generations only drop late updates.
     - cache unit test ``unrelated_erases_keep_entries``

   * - 23
     - Unit ports give widths as numbers, because the shared include is read after the port list, so a port such as ``result_ctx`` keeps 9 bits whatever ``CTX_COUNT`` is.
     - minor
     - Guarded width macros in ``rtl/include/rrm_widths.vh``, included above every module, give every port and field width.
     - lint of both builds (``make lint``)
   * - 24
     - The scheduler meets 3.125 ns only through the synthesis tool's wide-net buffering: with wide nets unbuffered, the removal stage's die register into the queue heads and the pick path miss by 739 ps.
     - serious
     - The per-die removal block is decoded and registered, the pick is one-hot to the queues, and the queue head moves a cycle after the pick.
     - ``make synth`` (the removal and pick paths are gone from the worst endpoints; the remaining misses are in the known issues), top tests ``latency`` and ``throughput``
   * - 25
     - The top-level reference model has no set mapping or LRU, so random tests with more than eight live keys in a set accept a miss where a hit was due.
     - serious
     - The model follows the specified set hash, eight ways, victim order and true LRU, and allows freedom only in the stated window of a lookup against an update.
     - top tests ``random`` (500 jobs on crowded sets, four seeds), ``four_page_types``, ``erase_race``
   * - 26
     - The elaboration check warns of reads past the end of the 272-entry context arrays.
     - minor
     - Reads of arrays that are not a power of two are guarded in place.
     - ``make elab``
   * - 27
     - A sense packet that starts in the cycle after the packet that completes its slot sees the slot still collecting, and is added into the finished bins.
     - serious
     - The end of a packet in flight closes a slot whose next end completes it.
     - soft unit test ``extra sense``
   * - 28
     - A context's generation comes round after 16 allocations, so a valley search can inherit the running minimum and base of an older job of the same context.
     - serious
     - An allocation clears the tracker's entry for its context.
     - valley unit test ``generation wrap``
   * - 29
     - The soft path and the policy each read ``SOFT_CFG.senses``, so a write between the grant and the die step leaves a slot waiting for senses that never come.
     - serious
     - The GRANT event carries the sense count of its slots, and the policy builds the die step from it.
     - soft unit test check on every GRANT (the configured count, clamped, with 0, 1, 3, 5 and 7 configured across the cases), policy unit tests ``grant_senses_1_refine``, ``grant_senses_4_readout_late``, ``grant_senses_2_two_codewords``, ``grant_senses_5``, ``grant_senses_1_same_context`` and ``grant_senses_4_same_context`` (consecutive jobs with different counts, the last two on one context), ``grant_pair_2_5`` and ``grant_pair_4_1`` (two jobs whose GRANTs are both taken before either die step leaves), and the policy unit test's random jobs, whose GRANTs carry 1 to 5. In every policy unit case the soft die step must carry the sense count of its own GRANT, and the count input carries noise outside GRANTs. Each side of the fix is checked in its own unit. The top-level ``soft_senses_write`` rewrites ``SOFT_CFG.senses`` (0, 1, 3, 5, 7 and random values) while 16 jobs wait for slots and start their die steps, and checks that every job's SENSE count is a clamped value in force from its ladder end to its first SENSE, that every slot takes that many packets and is read out, and that no packet is stale or bad. The grant is not seen at the ports, so a write between a grant and its die step is placed by timing only. In each of the three seeds of ``make test``, 11 to 13 of the 16 jobs see a write in the 8 cycles before their first SENSE, which follows the grant unless the block turns a grant into a SENSE in fewer cycles. Most jobs see more than one value in their span and are checked against all of them, so that test alone does not show which of them the grant took
   * - 30
     - A release or refinement timeout in the first cycles of the estimate stage still writes the LLR table, and a wrong-length packet of a released slot raises a sense error naming the slot's next owner.
     - minor
     - The table write starts only if the job still holds its slots, and a length error needs the slot's current generation.
     - soft unit tests ``refine timeout`` and ``release in refinement`` (the table keeps its entries after a timeout and a release while the read data is held back), ``release in the estimate stage`` and ``timeout in the estimate stage`` (the slots are freed in each cycle from the last read-back beat to the first table write, and the table keeps its entries, while a stop in either of the two cycles after the first write lets the write complete), ``estimate stage not stopped`` (the same refinement writes the table), cover point ``soft_refine_estimate_stop``, and the top-level ``soft_stale_wrong_length`` for the length error. The stop in the estimate stage is placed only in the unit test. The independent soft unit check and the top-level harness accept either table outcome when a timeout can meet the end of the read-back
   * - 31
     - The refinement engine reads back one beat every five cycles, so four codewords take longer than the default refinement timeout at the test clock, and every refinement holds its job's slots five times as long as its reads need.
     - serious
     - The engine takes one beat per cycle through a pipelined bin count and keeps its bursts back to back. Jobs are served in the order of their REFINE.
     - soft unit tests ``full rate``, ``gaps on R``, ``refine order``, ``order across a release``, ``order across a timeout``, top tests ``llr_bound``, ``soft_four_cw``, ``soft_refine_order``, ``soft_refine_timeout``
   * - 32
     - An error response in the cycle in which a burst is accepted lets the refinement offer one more burst, whose beats are then read and dropped.
     - serious
     - No burst is loaded or kept offered past its acceptance once an error response is seen.
     - soft unit test ``error during issue`` (slow address channel, 24 attempts)
   * - 33
     - A soft step whose sense packets never arrive while the op status returns OK waits for the job's deadline.
     - serious
     - The policy arms the decode timer at the soft step's die event, and READOUT re-arms it.
     - policy unit tests ``soft_senses_lost_xor_ok`` and ``soft_senses_lost_no_stripe`` (senses lost) and ``soft_readout_timeout_race`` (READOUT and timeout in one cycle), top test ``soft_lost_senses``
   * - 34
     - With wide nets unbuffered, the XOR wait list's two arbiters in series and the scheduler's drain limit ahead of its round robin miss 3.125 ns.
     - serious
     - Each XOR group is arbitrated beside the group arbiter, and the scheduler's drain limit selects between two finished grants. Both changes were checked with the equivalence checker against the previous netlists.
     - ``make synth``, XOR and scheduler unit and top tests
   * - 35
     - Only a packet with sense index 0 cleared a slot's bins, and a slot completed after its number of packets whatever their indices. A lost index-0 packet followed by a repeat, or a repeated or out-of-range index, completed the slot with bins that still held the previous owner's senses, and its LLRs and the refinement were built from them.
     - serious
     - The first packet a slot takes in its grant writes the bins, whatever its index. Each index is taken once per grant and must lie below the grant's sense count. A packet that breaks either rule fails the slot with one sense error, like a packet of the wrong length.
     - soft unit tests ``other index orders``, ``one slot from index 2``, ``repeated sense``, ``missing sense 0``, ``index above the sense count``, ``repeat of the wrong length``, ``first packet out of range`` and shuffled sense orders in ``random``, soft checker rules on sense indices and bin writes (``a_bad_index_error``, ``a_first_packet_writes``, ``a_bins_within_taken``), the independent soft unit check (``test-soft_check``, ``test-soft_check_full``), and the top-level ``soft_sense_repeat``, ``soft_sense_lost_first``, ``soft_sense_order`` and ``soft_sense_index_high``
   * - 36
     - With wide nets unbuffered, the soft wait list read a context's links through a context that the drop decision chose, so two lookups of the 272-entry list ran in series and the soft path missed 3.125 ns.
     - serious
     - The request valid chooses the context whose links are read, because a pop never shares a cycle with a request. The drop decision only enables the update. The new module was proved equivalent to the previous one with the list cut to 8 contexts.
     - ``make synth-unit-soft``, ``make synth``, soft unit tests
   * - 37
     - Integer valley weights round 5.47 to 5 and 6.56 to 7. From t = -14 to a valley near t = -56, two levels of one weight stay 2 steps apart while their valleys are 7 apart.
     - serious
     - Valley weights carry three fraction bits, and each level is rounded once after the full-precision multiply.
     - valley unit test (every proposal against the model on random fractional maps, ``exact halves``), the search study of the models (``make harness-tests``, ``test_valley_study``), and ``valley_accuracy`` in ``make measure`` with its short run ``valley_accuracy_whole_short`` in ``make test``
   * - 38
     - A two-level page balances its ones past the error minimum, so a fit based at the balance point probes into saturation half the time.
     - serious
     - Steering runs only while the metric is saturated. The fit is based on the running minimum, and the first probe goes to the side of the lower flanking steering point.
     - valley unit tests ``far start`` (both sides) and random steering traffic against the model, the search study of the models (``make harness-tests``, ``test_valley_study``) and the top-level ``valley_start`` for every page type
   * - 39
     - A flat stretch gives a secant quotient of 1,200 spacings, and equal disparities divide by zero.
     - serious
     - The largest jump is compared with the secant before any division and taken without dividing when the quotient would reach it or the disparities are equal.
     - valley unit test ``equal disparities``, ``largest jump up`` and ``largest jump down``, checker assertions that a guard jump divides nothing (``a_guard_no_divide``) and that no move exceeds the largest jump (``a_move_bounded``)
   * - 40
     - Three of four decodes of a steering read time out, its disparity counts one codeword, and the read became the fit base.
     - serious
     - A step without a metric records no disparity, takes no part in the base, bracket, secant or flanks, and ends steering. A probe without a metric is left out of the fit.
     - valley unit tests ``no metric while steering`` and ``no metric at a probe``, and the top-level ``valley_steering_timeout`` (a decode that misses its deadline at the second steering read and at the first probe)
   * - 41
     - The balance threshold scaled with the codeword count while the data's own imbalance grows with its square root.
     - minor
     - The saturation threshold per codeword of the fixed set ends steering, and no balance threshold is used.
     - valley unit tests ``one codeword`` and ``four codewords``, policy unit test (codeword count of every record)
   * - 42
     - An abort or deadline arrives while a job waits for a proposal behind up to 271 divisions.
     - minor
     - The job completes at once and the late proposal is dropped by generation.
     - valley unit test ``random ready`` and ``steering`` (replaced generations while divisions queue), and the top-level ``valley_steering_interrupts`` (abort, deadline and erase notify while a job steers)
   * - 43
     - The unit layouts timed their ports from the ideal clock edge while the registers inside saw 0.45 to 1 ns of clock tree, so hold repair padded every input with the insertion delay (about a fifth of the cells of the policy, the cache and the scheduler), and the buffers then sat on setup paths.
     - moderate
     - Port delays count from the clock's arrival at one flip-flop of the unit (``-reference_pin``), which stands for the register outside. A register-file macro is never the reference, because its clock arrives some 500 ps ahead of the flip-flops in the cache.
     - ``make pnr`` (hold buffers of each unit before and after, in the layout notes)
   * - 44
     - Firmware writes ``DIE_CMD`` release in the cycle in which the sweep times out the die's op. The release cancelled the out-of-service state, so the die took its next op while the first could still sit in the channel. A release of a die in service also cleared the op's record, so its status was dropped as stale.
     - serious
     - A release takes effect only on a die that is out of service before the cycle in which it is applied. A release that meets the timeout's sweep is dropped like any release of a die in service, and the op keeps its record.
     - scheduler unit tests ``release_against_sweep`` (release from two cycles before the sweep to two after) and ``release_in_service``, and the proof ``sched_one_op``
   * - 45
     - A sense beat passes the combiner's slot check in the cycle in which its slot is released and writes its bins a cycle later, into the slot's next generation.
     - minor
     - The write stage compares the beat's generation with the slot's present one again and drops the write, which then feeds no forwarding either.
     - soft unit test ``release against a beat`` (release swept across a packet) with ``a_write_present_gen`` in the soft checker, and the proof ``combine_prove``
   * - 46
     - Member reads of XOR recovery took ``TIME_BUDGET`` and not the time left to their job, so a member slower than that ended the stripe UNCORRECTABLE although the job's own deadline was later, and a job whose deadline came first completed DEADLINE with members still live.
     - serious
     - Each member read runs to its job's own deadline, and a member that completes DEADLINE stops the stripe with DEADLINE.
     - XOR unit tests (member reads checked against their job's random deadline, some already past, and the cases ``member deadline`` and ``member deadline before the job's abort``), job unit test ``member_jobs``, top-level ``xor_slow_member`` and ``xor_member_deadline``
   * - 47
     - A cache parity error or a corrupt status raised a health event naming die 0 and block 0. Die 0 is a real die, so firmware would refresh the wrong block.
     - moderate
     - A parity event carries the die, block and zone of the lookup or update that found it. A corrupt-status event sets a die-unknown bit.
     - cache unit tests ``parity_*`` (every event's key against the model), health unit tests (corrupt-status events carry the die-unknown bit), top-level ``health_die_unknown`` and ``health_parity``
   * - 48
     - The valley run at the highest retention setting: the defaults read and the table step are both saturated and the defaults read is lower. Steering starts at the table step and its second read times out, which ends steering. The fit's base is then the running minimum, the defaults read, which lies off the steering line, so its shift and flanks are undefined and the probes cannot reach the valley.
     - serious
     - When every step so far is saturated and the last step is a table step with a metric, steering starts there and the running minimum restarts there, so the base is always the start or a steering read.
     - top-level ``valley_start_timeout`` (lean build), valley unit test of the start rule (case ``defaults lowest, a steering read times out``), checker ``a_start_last_base``
   * - 49
     - The last table step timed out, so it has no metric. Starting from the step before it would need that step's offsets, metric and disparity, some 140 bits more per context.
     - minor
     - The search starts at the last step only when it is a table step with a metric, and otherwise at the best step. The policy's records carry a flag that a table step has been read.
     - valley unit test of the start rule (case ``last table step without a metric``)
   * - 50
     - With a step budget of 0 or an empty table, the last step is the defaults read, and a table whose steps do not grow in shift has a last step that is not the furthest.
     - minor
     - Only a table step can be the start. The interface states that firmware orders each page type's steps by growing shift.
     - valley unit test of the start rule (cases ``budget 0 after a hit``, ``budget 0 after a miss`` and ``defaults lowest, no steering reads``), top-level ``valley_start`` for every page type
   * - 51
     - The policy engine's file held about 770 lines of logic, past the team's split size, in the unit that is read most closely in a review.
     - minor
     - Split into event intake with its queues and arbiter, the decision and table stages, and the output stage with its step, removal and first-step queues, with no change of behaviour.
     - netlists of the single module and of the split proved equal in both directions (``make equiv-base-net-unit-policy``), policy unit tests, both top-level suites
   * - 52
     - Arrays whose size is not a power of two were read past their end: the register-file wrapper's row select, the soft wait list of 272 entries, and per-die state at other die counts. Simulation gave an unknown value there and the netlist any value, and nine equivalence proofs let the netlist take any value at those reads.
     - serious
     - Every such read goes through a copy padded with zero rows, or compares its index in place. The equivalence proofs always check the RTL's unknowns.
     - ``make equiv-synth-<unit>`` of the nine units and ``make pnr`` (routed netlists), soft unit test ``repeated ask``
   * - 53
     - ``s_req_tdata`` drove the request decode that fans out to every context in the cycle in which it arrived, so the block's timing depended on the integrator's input delay.
     - moderate
     - The tag is checked at the port, and the context table, the descriptor broadcast and the abort queue are written from registers in the next cycle. Intake admits while two abort-queue entries are free.
     - job unit tests, checker ``a_live_tag_refused``, top-level ``latency``, ``throughput`` and ``first_cycle``, ``latency_full`` in ``make measure``, ``make synth``
   * - 54
     - Line and branch coverage counted points reached only from the random state before the first reset, so index guards that nothing after reset reaches showed as covered.
     - moderate
     - Coverage counts are cleared when each model's first reset ends, and a run whose models were not all cleared is refused.
     - ``make coverage``, policy unit case ``length_above_table``, soft unit cases ``sense count 0`` and ``sense count 7``
   * - 55
     - The reset value of the policy's job-state write enable was waived as a planted fault that no test could see.
     - minor
     - A policy unit case resets the unit between two jobs of one context and one generation.
     - policy unit test ``reset_between_jobs``, planted fault ``m63`` killed
   * - 56
     - No top-level test raised a cache parity error, raced a sense packet against its slot's release, or sent a member read after its job's deadline.
     - moderate
     - Tests added. A parity error is planted by a deposit from the testbench into the simulation model's tag array, with no switch in the RTL.
     - top-level ``health_parity`` (both builds), ``soft_release_race``, ``soft_abort_sense_race``, ``soft_deadline_sense_race``, ``STALE_SENSE`` checked in the soft abort and deadline tests, ``xor_late_member``
   * - 57
     - An abort or deadline meets a soft step after its die step and before READOUT. The job completed at once, but a slot is read out as soon as its own senses are in and READOUT can reach the policy after the stop, so a soft decode of the job could still write its buffer after the completion.
     - serious
     - A stop that meets a soft step lets the step end as it would without the stop.
     - top-level ``soft_deadline_sense_race`` (seeds 5 and 8 failed before the fix), ``soft_deadline_split_readout``, policy unit tests ``stop_readout_started`` and ``stop_readout_started_lost_decode``, checker ``a_soft_step_drains``
   * - 58
     - A soft step's sense-wait timer fires before READOUT while an earlier slot of the job is on ``m_llr`` or with the soft decoder. That slot's deadline counts from its last sense, so the job went on to XOR recovery or completed while the decode could still write its buffer.
     - serious
     - The timeout releases the slots at once and arms the timer again as a drain, against the release time plus ``DEC_DEADLINE`` plus 2 µs. The job moves on when the drain expires. Case 59 put the drain span in place of ``DEC_DEADLINE``.
     - top-level ``soft_lost_second_slot`` (failed before the fix), ``soft_lost_senses``, policy unit tests ``soft_second_slot_lost`` and ``deadline_second_slot_lost``, policy checker assertions of the drain (``a_sense_wait_timeout_drain``, ``a_drain_holds_job``)
   * - 59
     - Firmware lowers ``DEC_DEADLINE`` while a soft step waits for sense packets. A slot whose last sense came before the write carries a decode deadline formed with the old value, but the drain after the sense-wait timeout ran for the new, shorter value, so the job could complete while the soft decoder could still write its buffer.
     - serious
     - The drain runs for the drain span, which holds the value before a lowering write for as long as a decode deadline formed with it can last.
     - top-level ``soft_drain_span``, ``soft_drain_span_twice``, ``soft_drain_span_raise`` and ``soft_drain_span_after`` (seven of their eight entries failed before the fix), register unit test cases of the hold, register checker assertions of the span (``a_span_held_until_end``)
   * - 60
     - In a build with fewer than 256 contexts, a read or abort whose tag is at or above ``CTX_COUNT`` was accepted and indexed a context that does not exist, or a member context.
     - moderate
     - Such a request is dropped as a bad request. In the shipped builds the tag cannot exceed the context count, and the compare is not built.
     - job unit builds ``jobs_small`` and ``jobs_small_lean``, phase ``tag_out_of_range``, and the job unit's proof (``a_tag_over_refused``). No top-level test runs at a reduced context count

   * - 61
     - The aging bound is 16 and hits to dies 0 to 19 arrive one per cycle while die 100 waits. The aged pick delays the first step of one request, and with an interpolation stage on the path its first op reaches ``m_op`` 11 cycles after the request. The spare cycle that absorbed such a slip was spent.
     - serious
     - The first step is enqueued from the way compare as before, and the interpolated offsets follow a cycle later into arrays of their own in the scheduler and the policy. The tracker compare is their first reader, and a first step picked in the cycle of their write takes them from a forward register.
     - top-level ``latency``, ``latency_quiet`` and ``interp_latency`` (both builds), ``latency_full`` in ``make measure``, scheduler unit tests ``first_read_earliest_pick`` and ``first_read_behind_aged_steps``, scheduler checker ``a_first_offsets_at_issue`` and the scheduler proof's ``a_first_read_offsets``
   * - 62
     - A job reads zone 1 at ``t = 12`` with ``z = 10`` and ``n = 26`` and passes at 22. Before its update, zone 2 recovers at 30 and its confidence restarts, so an update that judged the neighbour again stored 22 as zone 1's centre. In the mirror case the neighbour qualified only at the update, which stored -2.
     - serious
     - The lookup result carries the zone entry's own offsets and the first read's offsets apart, the policy keeps both, and a first-read pass after a hit sends the zone entry's offsets. The update never looks at the neighbour.
     - top-level ``interp_review`` (both builds), policy unit test ``interp_first_pass``, cache unit test ``interp_nbr_change``, policy checker ``a_first_pass_sends_zone``
   * - 63
     - With the set index formed from die and block only, a set holds two whole blocks, and for random blocks at half the cache the hits fall far below the warm-cache target.
     - serious
     - The index keeps the zone. Copy A of the tags and data is split into an even and an odd half by index bit 0, where adjacent zones always differ, so one lookup reads both sets. The erase still clears four sets.
     - ``warm_cache`` and ``warm_cache_profile`` in ``make measure``, ``warm_cache_short`` and ``warm_cache_profile_short`` in ``make test``, cache unit tests ``interp_random`` and ``interp_qualification``
   * - 64
     - The update subtracted the interpolation from recovered offsets, with the neighbour as a slope reference. With true offsets 0, a zone entry of 20 and a stale neighbour of 30, each failed read pushed the zone further down, and a hit that decoded worse than the defaults no longer settled.
     - serious
     - A recovery stores its offsets uncorrected. Interpolation needs both entries at ``INTERP_CFG.min_conf``, so a relearned entry stays flat until its own zone confirms it.
     - top-level ``interp_stale`` (both builds)
   * - 65
     - The centres and the products ``k D`` lag a write to a boundary or to ``WL_LAST`` by a cycle, so a request could pair the new zone with old weights.
     - minor
     - Intake commits the boundaries, ``WL_LAST``, ``INTERP_CFG`` and everything formed from them together, three register stages after the register file. A request from the fourth cycle after the write sees the new state, and an earlier one the old.
     - job unit test ``interp_register_writes``, top-level ``interp_writes`` (both builds), job checker ``a_committed_three_cycles``
   * - 66
     - ``last_z = F_(z+1) - 1`` in unsigned arithmetic gives 1,023 for an empty zone 0 with ``ZONE0 = 0``, which then looks non-empty with its centre at 511.
     - minor
     - Signed arithmetic, and an empty zone takes part in no interpolation.
     - job unit test ``interp_empty_zones``, top-level ``interp_zones`` (both builds)
   * - 67
     - One lookup can find parity errors in the zone's set and in the neighbour's set in one cycle, which the one-event rule of the lookup did not allow for.
     - minor
     - Each set raises its own event with its own key, staged in a buffer of its own, and the pair counts once. The zone's set is cleaned up first.
     - cache unit test ``interp_parity``, health unit test cases of the neighbour source, top-level ``interp_parity`` (both builds)
   * - 68
     - A cached first read is not clamped, so a commit that narrows a legal range leaves cached and interpolated values outside it.
     - minor
     - None at the time. An interpolated value lies between two cached values and is clamped no more than they are. Case 83 later made every first read clamped.
     - none
   * - 69
     - The interface said that a read past ``WL_LAST`` lies in zone 3 above its centre. With ``ZONE0 = 100``, ``ZONE1 = 400``, ``ZONE2 = 800`` and ``WL_LAST = 500``, wordline 550 lies in zone 2 below its centre and has zone 1 as its neighbour.
     - minor
     - The interface now says that only a read in zone 3 past ``WL_LAST`` has no neighbour, and that other zones follow the general rules.
     - job unit test ``interp_empty_zones``, top-level ``interp_zones`` (both builds)
   * - 70
     - A die-invalidate repeats a tainted first read, and the interface did not say whether the repeat used the interpolated offsets or the zone entry's.
     - minor
     - The repeat keeps the interpolated offsets, and a pass on it is a first-read pass that sends the zone entry's offsets.
     - policy unit tests ``interp_taint_with_first`` and ``interp_taint_with_start``
   * - 71
     - A first step taken at once is picked in cycle 4, the cycle in which its interpolated offsets are written. The register-file array returns the old word for a read of the address being written, so the first op went out at the offsets of the context's previous job.
     - serious
     - A forward register holds the offsets written in the cycle of the read and is selected when its context matches.
     - scheduler unit test ``first_read_earliest_pick``, scheduler checker ``a_first_offsets_at_issue`` and the scheduler proof's ``a_first_read_offsets``

   * - 72
     - Die d is eligible with a background job waiting when a hit for d arrives. The new first step is picked in cycle 4, the cycle in which its offsets are written, and the step store returns the previous job's offsets, so the READ would go out at the wrong offsets.
     - serious
     - Already fixed by the forward register of case 71. The clamp stays in the lookup's interpolation stage, so the forwarded value is the one written.
     - top-level ``edge_eligible_die`` (both builds, with extrapolation on), scheduler unit test ``first_read_earliest_pick``, scheduler checker ``a_first_offsets_at_issue`` and the scheduler proof's ``a_first_read_offsets``, and top-level ``temp_eligible_die`` (both builds, with temperature compensation and extrapolation on)
   * - 73
     - With a reference temperature of 85, a coefficient of -32 and a die at 25 degrees, the term is +30. A zone recovered at -40 stores -70, saturated to -64, so every later read at 25 degrees starts at -34, fails and stores -64 again, and the zone never warms.
     - serious
     - Cache levels become signed 8-bit offsets at the reference temperature, so the difference needs no saturation.
     - top-level ``temp_relearn`` (both builds: the case itself and its mirror, relearned and then hit on the first read), cache unit test ``entry_8bit``, policy unit case ``temp_update_extremes``
   * - 74
     - On a die far above the reference temperature every first read from a cached value clamps. A clamp event per read floods the 64-entry event queue, which then loses refresh and error events, and the clamp bit no longer points at an illegal table.
     - serious
     - A prediction clamp counts in ``COUNTER 26`` and raises no event, interrupt or completion clamp bit. Table and valley clamps keep theirs.
     - top-level ``edge_clamp`` (both builds: counter, empty event queue, no clamp bit, and a clamped table value that still raises its event, bit and count), policy unit cases ``defaults_clamped_table_clamp`` and ``defaults_clamped_pass``, cache unit test ``clamp_ends``, register unit cases of counter 26. and top-level ``temp_hot_clamp`` (both builds), the hot-die case itself
   * - 75
     - Zone 0 is taught at wordline 5 of a 256-wordline zone with a linear profile. A read at wordline 10 extrapolates to -44 against a true -35.5 and a flat -36, because an entry taught on the read's side of the centre is pushed further the wrong way.
     - serious
     - Kept. Averaged over teaching and reading wordlines of a linear profile, extrapolation's mean-square error is about 0.53 of the half-zone squared against 0.67 for flat offsets. The warm-cache runs report a variant with teaching reads spread over the zone.
     - ``warm_cache_profile_spread`` and ``warm_cache_profile_spread_flat`` in ``make measure``
   * - 76
     - Built as separate steps, the first-read stage (multiply, rounding, two adds, clamp) could outgrow the clock.
     - minor
     - One difference, one multiply by the 4-bit weight, the rounding carry and one add, with the legal bounds of the job's bank and page type selected and registered a cycle earlier, so the clamp is a compare beside the add.
     - ``make synth`` slack of the lookup stage, layout of the history cache in ``make pnr``
   * - 77
     - With 8-bit entries and the temperature term, the sum before the clamp reaches about +-430, wider than the interpolation sum.
     - minor
     - The designers size it from the inputs the plan states.
     - cache unit test ``temp_sum_extremes`` (entries at +127 and -128, ``t`` 15 both ways, ``c`` at -64, 0 and +63), beside ``clamp_extremes``
   * - 78
     - With ``ZONE2`` at 768 and ``WL_LAST`` at 700, zone 2 still ends at 767, so its centre and the weights near it ignore ``WL_LAST``.
     - minor
     - None. Only zone 3 ends at ``WL_LAST``.
     - none
   * - 79
     - Writing the reference temperature, the enable bit or the coefficients changes the meaning of every stored entry, and a compensation-off figure taken on a cache warmed with compensation on mixes references.
     - minor
     - Firmware sets them before traffic. No command clears the whole cache, so the interface tells firmware that changes them later to reset the block or accept the relearning. A run that compares off with on warms with its own setting.
     - ``warm_cache_temp`` and ``warm_cache_temp_flat`` in ``make measure``, each warmed with its own setting
   * - 80
     - After a failed hit whose first read is zero, the read at the defaults repeats the first read.
     - minor
     - None. The released ladder does the same.
     - none
   * - 81
     - With auto-restore on, a die left at a non-zero default is restored to zero when it goes idle, so the next miss needs a SET_OFFSETS.
     - minor
     - None. Auto-restore is firmware's choice, and the interface notes the cost under Temperature compensation.
     - none
   * - 82
     - The start record was to rebuild the zone entry's levels from the first read, which a clamped or extrapolated level cannot undo.
     - minor
     - The start record keeps the zone entry's own levels, and a first-read pass after a hit sends them.
     - top-level ``edge_confirm`` (both builds, after a clamped and after an extrapolated first read), policy unit case ``confirm_after_clamp``
   * - 83
     - Case 68 left cached first reads unclamped, and an extrapolated value can leave its legal range, as can any value after a commit that narrows a range.
     - minor
     - Every first read, of a hit or a miss, and the read at the defaults after a failed hit are clamped to the legal ranges of the job's bank. This replaces the answer to case 68.
     - top-level ``edge_clamp`` and ``edge_offsets`` (both builds), cache unit tests ``clamp_ends``, ``clamp_extremes`` and ``clamp_random``, policy unit cases ``miss_clamped_first`` and ``defaults_other_bank``
   * - 84
     - Read R1 (plane 0, no TLAST) opens group slot 7 and the FTL pauses. R1 passes its deadline, the scheduler frees slot 7, and R2 (plane 1, TLAST) joins the freed slot. R2 is in no queue and never issues, and slot 7 is freed twice, so two later groups share it.
     - serious
     - A slot and its queue entry live until the group is closed and then either its last DATA_OUT status has returned or it has no member left. An open group with no member stays linked and is never eligible. A gap of ``PLANE_CFG.gap`` cycles ends a packet.
     - top-level ``plane_open_leave`` (both builds: a member's deadline and an abort inside an open packet, then the rest of the packet and another packet), scheduler unit cases ``group_slot_lifetime`` and ``group_emptied``, the intake checker's slot assertions and the scheduler checker's slot lifetime assertions
   * - 85
     - A group of tags 10 and 11 waits on die 3 with tag 10's queue node as the group's entry. An abort of tag 10 unlinks the group and tag 11 never issues. Without the unlink, tag 10 reused on die 5 splices die 3's queue into die 5's.
     - serious
     - Every group slot has a queue node of its own, numbered after the contexts, and a member that leaves never unlinks it.
     - top-level ``plane_abort_reuse`` (both builds: the first member aborted while its group waits, and its tag reused on another die at once), scheduler unit case ``group_abort_reuse``
   * - 86
     - Four-plane group on die 5. Member 2's DATA_OUT has gone out when firmware invalidates die 5. Repeating member 2's step at once lets it pass and complete while its first decode can still write its buffer until that decode's deadline.
     - serious
     - A member whose DATA_OUT has gone out ends its step as a single job does, with its decode deadline. Members whose DATA_OUT has not gone out end TAINTED and repeat as single reads.
     - top-level ``plane_invalidate`` (both builds: die-invalidates before, between and after the DATA_OUTs of a group, with decode deadlines past the repeat), scheduler unit case ``group_taint``
   * - 87
     - A back-to-back packet of four hits with every plane holding its offsets. Checking all four members' offsets in one cycle needs four reads of the one-port first-step store, so the first op goes out 12 cycles after the closing read.
     - serious
     - The group is eligible at its first member and takes the die at once. The issue stage checks one member per cycle, SET_OFFSETS may go out while the group is open, and the first PLANE_READ waits for the close. A packet's first op is due within 10 cycles of the handshake of its closing read, and a single read keeps its own budget.
     - ``plane_latency`` in ``make test`` and ``plane_latency_full`` in ``make measure`` (packets of four hits with single reads to other dies, at most 10 cycles from the closing read), scheduler unit case ``group_latency``
   * - 88
     - A member whose deadline passes just after its group is picked stays for up to twelve ops of the group step, past the completion bound of one op timeout.
     - serious
     - Kept. A member that holds the die stays to the end of the group step, and a group member's bound is its time budget plus twelve op timeouts, ``PLANE_CFG.gap`` cycles, one decode timeout and 1 µs.
     - top-level ``plane_member_bound`` (both builds), and the harness's completion bound of group members in every test. The scheduler's progress proof does not reach a group step (see Formal proofs)
   * - 89
     - A commit between the second and third reads of a packet binds the later reads to the other bank, so one multi-plane operation mixes the PLANE_READ bytes of two banks.
     - minor
     - A read joins a group only if it is bound to the same bank.
     - top-level ``plane_commit`` (both builds: a commit after the first, second and third read of a packet)
   * - 90
     - The tracker in a one-port RAM read at the pick needs a second read to merge a SET_OFFSETS status, which changes only one page type's levels, so either the pick or ``s_opst`` stalls.
     - minor
     - The tracker and the group slots are flops.
     - ``make synth`` figure of the scheduler's issue stage (see Known issues)
   * - 91
     - A soft step of a job without a stripe group meets a die-invalidate at its SENSE or its DATA_OUT. The step ended as failed and the job completed UNCORRECTABLE, although a repeat at the same offsets would have decoded.
     - serious
     - A soft step ended by a die-invalidate releases its slots, drains where a DATA_OUT went out, asks for slots again and is repeated at the same offsets under a new step number. The repeat is not counted again as a soft read.
     - top-level ``soft_invalidate`` (four phases, with and without a stripe group), policy unit cases ``soft_taint_no_data_out_repeat``, ``soft_taint_drain_repeat``, ``soft_taint_after_readout_repeat`` and ``soft_taint_twice_repeat``
   * - 92
     - Slot 0 of a soft step is read out and with the soft decoder when the status of the step's DATA_OUT reports failure before READOUT. The job completed OP_ERROR at once, and the soft decoder could still write its buffer.
     - serious
     - A soft step that ends on an op error, an op timeout or a die-invalidate after a DATA_OUT went out releases its slots and drains, as after a decode timeout before READOUT, before it completes or repeats.
     - top-level ``soft_error_drain`` (failure status, op timeout and die-invalidate, and a failed SENSE that completes at once) and the harness's check that no job completes while a soft decode of it can still report, policy unit cases ``soft_error_drain``, ``soft_timeout_drain`` and ``soft_taint_drain_abort``


Notes that changed no part of the plan:

- At full size the RAMs tile into several hundred register-file macros. Synthesis and timing run at full size, the layout runs unit by unit at full size, and gate-level simulation runs at a reduced size.
- Measuring the recovery figure needs thousands of full-size decodes, so the harness spreads decodes over the machine's cores.
