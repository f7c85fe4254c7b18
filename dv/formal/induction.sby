# Induction of the read and write properties, one property per task. The
# plain tasks run on the harness with traps tied off, the trap_ tasks on the
# harness with interrupts, HALT and unit faults, and the abort_ tasks on the
# harness with ABORT requests as well.
[tasks]
tail state plain
commit state plain
window state plain
mirror state plain
stopped state plain
registered state plain
squash_flop state plain
no_trap state plain
horizon state plain
record_tag state plain
record_window state plain
record_live state plain
record_groups state plain
record_fields state plain
record_done state plain
record_flow state plain
group_order state plain
ready_bits state plain
one_writer state plain
bank_write state plain
queue state plain
queue_after state plain
collector state plain
unit state plain
in_flight state plain
done state plain
point state plain
no_abort state plain
queue_flush state plain
fault state plain
whole state plain
resume state plain
may_trap state plain
remnant state plain
fault_held state plain
clear_order state plain
unit_fault state plain
landed state plain
record_lanes state plain
request operands plain
read_after_write events plain
write_in_order events plain
write_own_group events plain
write_once events plain
write_behind_horizon events plain
issue_own_group events plain
no_group_skipped events plain
dispatch_tag events plain
dispatch_free_record events plain
nothing_lost events plain
trap_tail state tail traps
trap_commit state commit traps
trap_window state window traps
trap_mirror state mirror traps
trap_stopped state stopped traps
trap_registered state registered traps
trap_squash_flop state squash_flop traps
trap_horizon state horizon traps
trap_record_tag state record_tag traps
trap_record_window state record_window traps
trap_record_live state record_live traps
trap_record_groups state record_groups traps
trap_record_fields state record_fields traps
trap_record_done state record_done traps
trap_record_flow state record_flow traps
trap_group_order state group_order traps
trap_ready_bits state ready_bits traps
trap_one_writer state one_writer traps
trap_bank_write state bank_write traps
trap_queue state queue traps
trap_queue_after state queue_after traps
trap_collector state collector traps
trap_unit state unit traps
trap_in_flight state in_flight traps
trap_done state done traps
trap_point state point traps
trap_no_abort state no_abort traps
trap_queue_flush state queue_flush traps
trap_fault state fault traps
trap_whole state whole traps
trap_resume state resume traps
trap_may_trap state may_trap traps
trap_remnant state remnant traps
trap_fault_held state fault_held traps
trap_clear_order state clear_order traps
trap_unit_fault state unit_fault traps
trap_landed state landed traps
trap_record_lanes state record_lanes traps
trap_request operands request traps
trap_read_after_write events read_after_write traps
trap_write_in_order events write_in_order traps
trap_write_own_group events write_own_group traps
trap_write_once events write_once traps
trap_write_behind_horizon events write_behind_horizon traps
trap_issue_own_group events issue_own_group traps
trap_no_group_skipped events no_group_skipped traps
trap_dispatch_tag events dispatch_tag traps
trap_dispatch_free_record events dispatch_free_record traps
trap_nothing_lost events nothing_lost traps
trap_squash_unlanded events squash_unlanded traps
trap_squash_young_end events squash_young_end traps
abort_tail state tail aborts
abort_commit state commit aborts
abort_window state window aborts
abort_mirror state mirror aborts
abort_stopped state stopped aborts
abort_registered state registered aborts
abort_squash_flop state squash_flop aborts
abort_horizon state horizon aborts
abort_record_tag state record_tag aborts
abort_record_window state record_window aborts
abort_record_live state record_live aborts
abort_record_groups state record_groups aborts
abort_record_fields state record_fields aborts
abort_record_done state record_done aborts
abort_record_flow state record_flow aborts
abort_group_order state group_order aborts
abort_ready_bits state ready_bits aborts
abort_one_writer state one_writer aborts
abort_bank_write state bank_write aborts
abort_queue state queue aborts
abort_queue_after state queue_after aborts
abort_collector state collector aborts
abort_unit state unit aborts
abort_in_flight state in_flight aborts
abort_done state done aborts
abort_point state point aborts
abort_queue_flush state queue_flush aborts
abort_fault state fault aborts
abort_whole state whole aborts
abort_resume state resume aborts
abort_may_trap state may_trap aborts
abort_remnant state remnant aborts
abort_fault_held state fault_held aborts
abort_clear_order state clear_order aborts
abort_unit_fault state unit_fault aborts
abort_landed state landed aborts
abort_record_lanes state record_lanes aborts
abort_request operands request aborts
abort_read_after_write events read_after_write aborts
abort_write_in_order events write_in_order aborts
abort_write_own_group events write_own_group aborts
abort_write_once events write_once aborts
abort_write_behind_horizon events write_behind_horizon aborts
abort_issue_own_group events issue_own_group aborts
abort_no_group_skipped events no_group_skipped aborts
abort_dispatch_tag events dispatch_tag aborts
abort_dispatch_free_record events dispatch_free_record aborts
abort_nothing_lost events nothing_lost aborts
abort_squash_unlanded events squash_unlanded aborts
abort_squash_young_end events squash_young_end aborts

[options]
mode prove
depth 1
timeout 1200
multiclock off

[engines]
smtbmc bitwuzla

[script]
plain: read_rtlil induction.il
traps: read_rtlil induction_traps.il
aborts: read_rtlil induction_abort.il

# layers
select -set state c:*InvariantTail c:*InvariantCommit c:*InvariantWindow c:*InvariantMirror c:*InvariantStopped c:*InvariantTrapRegistered c:*InvariantTrapSquash c:*InvariantNoTrap c:*HorizonMatches c:*InvariantRecordTag c:*InvariantRecordInWindow c:*InvariantRecordLive c:*InvariantRecordGroups c:*InvariantRecordFields c:*InvariantRecordDone c:*InvariantRecordFlow c:*InvariantGroupOrder c:*InvariantReadyBits c:*InvariantOneWriter c:*InvariantBankWrite c:*InvariantQueue c:*InvariantQueueAfter c:*InvariantCollector c:*InvariantUnit c:*InvariantInFlight c:*InvariantDone c:*InvariantTrapPoint c:*InvariantTrapAbort c:*InvariantTrapQueue c:*InvariantTrapFault c:*InvariantTrapWhole c:*InvariantTrapResume c:*InvariantTrapMayTrap c:*InvariantTrapRemnant c:*InvariantTrapFaultHeld c:*InvariantTrapClearOrder c:*InvariantTrapUnitFault c:*InvariantLandedBehindHorizon c:*InvariantRecordLanes
select -set operands c:*RequestWritten

# property of the task
tail: select -set target c:*InvariantTail
commit: select -set target c:*InvariantCommit
window: select -set target c:*InvariantWindow
mirror: select -set target c:*InvariantMirror
stopped: select -set target c:*InvariantStopped
registered: select -set target c:*InvariantTrapRegistered
squash_flop: select -set target c:*InvariantTrapSquash
no_trap: select -set target c:*InvariantNoTrap
horizon: select -set target c:*HorizonMatches
record_tag: select -set target c:*InvariantRecordTag
record_window: select -set target c:*InvariantRecordInWindow
record_live: select -set target c:*InvariantRecordLive
record_groups: select -set target c:*InvariantRecordGroups
record_fields: select -set target c:*InvariantRecordFields
record_done: select -set target c:*InvariantRecordDone
record_flow: select -set target c:*InvariantRecordFlow
group_order: select -set target c:*InvariantGroupOrder
ready_bits: select -set target c:*InvariantReadyBits
one_writer: select -set target c:*InvariantOneWriter
bank_write: select -set target c:*InvariantBankWrite
queue: select -set target c:*InvariantQueue
queue_after: select -set target c:*InvariantQueueAfter
collector: select -set target c:*InvariantCollector
unit: select -set target c:*InvariantUnit
in_flight: select -set target c:*InvariantInFlight
done: select -set target c:*InvariantDone
point: select -set target c:*InvariantTrapPoint
no_abort: select -set target c:*InvariantTrapAbort
queue_flush: select -set target c:*InvariantTrapQueue
fault: select -set target c:*InvariantTrapFault
whole: select -set target c:*InvariantTrapWhole
resume: select -set target c:*InvariantTrapResume
may_trap: select -set target c:*InvariantTrapMayTrap
remnant: select -set target c:*InvariantTrapRemnant
fault_held: select -set target c:*InvariantTrapFaultHeld
clear_order: select -set target c:*InvariantTrapClearOrder
unit_fault: select -set target c:*InvariantTrapUnitFault
landed: select -set target c:*InvariantLandedBehindHorizon
record_lanes: select -set target c:*InvariantRecordLanes
request: select -set target c:*RequestWritten
read_after_write: select -set target c:*ReadAfterWrite
write_in_order: select -set target c:*WriteInOrder
write_own_group: select -set target c:*WriteOwnGroup
write_once: select -set target c:*WriteOnce
write_behind_horizon: select -set target c:*WriteBehindHorizon
issue_own_group: select -set target c:*IssueOwnGroup
no_group_skipped: select -set target c:*NoGroupSkipped
dispatch_tag: select -set target c:*DispatchTag
dispatch_free_record: select -set target c:*DispatchFreeRecord
nothing_lost: select -set target c:*NothingLost
squash_unlanded: select -set target c:*SquashUnlanded
squash_young_end: select -set target c:*SquashYoungEnd

# properties assumed in the same cycle
state: select -set below c:nothing
operands: select -set below @state
events: select -set below @state @operands

# Every other property is assumed in the cycle before. No task assumes its
# own layer or a higher one in the cycle it checks, so together the tasks make
# one induction over all the properties.
chformal -assert -delay 1 c:* @below @target %u %d
chformal -assert -assert2assume c:* @target %d

[files]
plain: ../../build/formal/induction.il
traps: ../../build/formal/induction_traps.il
aborts: ../../build/formal/induction_abort.il
