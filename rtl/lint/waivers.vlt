`verilator_config

// The register file grants every protection level the same access, so PPROT is not decoded.
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/rrm_regs.v" -match "*s_apb_pprot*"

// Every module includes the whole table of shared encodings and uses a few of them. A file-only waiver covers just the first
// module that includes the table, so the names are matched too.
lint_off -rule UNUSEDPARAM -file "*rtl/include/rrm_defs.vh" -match "*RRM_*"

// The command builder keeps only plane, block, wordline and buffer address of each descriptor.
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/rrm_cmd_build.v" -match "*desc_wr_data*"

// The credit count keeps room in the output queue, so its ready is only checked by the bound checker.
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/rrm_cmd_build.v" -match "*queue_in_ready*"

// rrm_policy_job: the copies of a step's outcome are read only by the bound checkers.
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/rrm_policy_job.v" -match "*'outcome_*"

// History cache: the erase word carries reserved bits above the block field.
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/rrm_hcache_update.v" -match "*'s_erase_data'*"
// History cache: the registered grants keep a free entry in the op queue, so its ready is read only by the bound checker.
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/rrm_hcache_update.v" -match "*'queue_in_ready'*"

// rrm_die_sched: lookup quality fields go to the policy, and the scheduler takes its first offsets from first_*
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/rrm_die_sched.v" -match "*result_conf*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/rrm_die_sched.v" -match "*result_blkgen*"
// rrm_die_sched: op timers compare usec_now directly and need no tick
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/rrm_die_sched.v" -match "*usec_tick*"
// rrm_die_state: the status beat carries its fields and check byte in the low 40 bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/rrm_die_state.v" -match "*s_opst_tdata*"
// rrm_die_issue: a level map word holds polarity and range beside the page type, read by the policy
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/rrm_die_issue.v" -match "*tbl_wr_data*"
// rrm_die_events and rrm_die_enqueue: buffers are sized never to fill, which the bound checker asserts
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/rrm_die_enqueue.v" -match "*fb_in_ready*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/rrm_die_events.v" -match "*ev_level*"

// rrm_top: inputs of the soft path and of the AXI master, which the build without both leaves unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/rrm_top.v" -match "*'s_sense_t*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rrm_top.v" -match "*'m_llr_tready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rrm_top.v" -match "*'m_axi_*"

// rrm_die_issue and rrm_grp_step: a group node is numbered after the contexts, and its slot is the low bits of the difference
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/rrm_die_issue.v" -match "*'issue_node_reg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/rrm_grp_step.v" -match "*'pick_node'*"

// rrm_die_sched, rrm_die_pick, rrm_die_issue, rrm_die_queue and rrm_die_enqueue: without XOR members there are 256 contexts, and the top context bit only travels in identities
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/rrm_die_sched.v" -match "*_ctx'?8?"
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/rrm_die_pick.v" -match "*_ctx'?8?"
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/rrm_die_issue.v" -match "*_ctx'?8?"
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/rrm_die_queue.v" -match "*_ctx'?8?"
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/rrm_die_enqueue.v" -match "*_ctx'?8?"

// rrm_cmd_build: without XOR members the descriptor copy has 256 entries, and the top context bit only travels in identities
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/rrm_cmd_build.v" -match "*'desc_wr_ctx'*"

// rrm_valley: without XOR members there are 256 contexts, and the top context bit only travels in identities
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/rrm_valley.v" -match "*'desc_wr_ctx'*"
