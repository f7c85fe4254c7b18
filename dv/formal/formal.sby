# Proofs on the formal harness, with a window of two slots. Each task keeps
# its own assertions. read, write, squash, places and lanes run with ABORT
# requests tied off, and pdr and abort run with everything. reach looks for
# every cover with ABORT tied off, as read and write see the design.
[tasks]
pdr
read
write
squash
places
lanes
abort
reach

[options]
pdr: mode prove
read: mode bmc
read: depth 11
write: mode bmc
write: depth 11
squash: mode bmc
squash: depth 12
places: mode bmc
places: depth 10
lanes: mode bmc
lanes: depth 16
abort: mode bmc
abort: depth 12
reach: mode cover
reach: depth 12
timeout 900
multiclock off

[engines]
pdr: abc pdr
read: abc bmc3
write: abc bmc3
squash: abc bmc3
places: abc bmc3
lanes: abc bmc3
abort: abc bmc3
reach: smtbmc yices

[script]
read: read_slang -DSYNTHESIS -DNVP_WINDOW_DEPTH=2 -G Abort=0 -I . nvp_pkg.sv nvp_ram_2p.sv nvp_issue_queue.sv nvp_issue_scoreboard.sv nvp_issue.sv nvp_age_pick.sv nvp_vrf_read.sv nvp_vrf_collect.sv nvp_vrf_write.sv nvp_vrf.sv nvp_trap_commit.sv nvp_trap_ctrl.sv nvp_trap.sv nvp_formal_unit.sv nvp_formal_top.sv --top nvp_formal_top
reach: read_slang -DSYNTHESIS -DNVP_WINDOW_DEPTH=2 -G Abort=0 -I . nvp_pkg.sv nvp_ram_2p.sv nvp_issue_queue.sv nvp_issue_scoreboard.sv nvp_issue.sv nvp_age_pick.sv nvp_vrf_read.sv nvp_vrf_collect.sv nvp_vrf_write.sv nvp_vrf.sv nvp_trap_commit.sv nvp_trap_ctrl.sv nvp_trap.sv nvp_formal_unit.sv nvp_formal_top.sv --top nvp_formal_top
write: read_slang -DSYNTHESIS -DNVP_WINDOW_DEPTH=2 -G Abort=0 -I . nvp_pkg.sv nvp_ram_2p.sv nvp_issue_queue.sv nvp_issue_scoreboard.sv nvp_issue.sv nvp_age_pick.sv nvp_vrf_read.sv nvp_vrf_collect.sv nvp_vrf_write.sv nvp_vrf.sv nvp_trap_commit.sv nvp_trap_ctrl.sv nvp_trap.sv nvp_formal_unit.sv nvp_formal_top.sv --top nvp_formal_top
squash: read_slang -DSYNTHESIS -DNVP_WINDOW_DEPTH=2 -G Abort=0 -I . nvp_pkg.sv nvp_ram_2p.sv nvp_issue_queue.sv nvp_issue_scoreboard.sv nvp_issue.sv nvp_age_pick.sv nvp_vrf_read.sv nvp_vrf_collect.sv nvp_vrf_write.sv nvp_vrf.sv nvp_trap_commit.sv nvp_trap_ctrl.sv nvp_trap.sv nvp_formal_unit.sv nvp_formal_top.sv --top nvp_formal_top
places: read_slang -DSYNTHESIS -DNVP_WINDOW_DEPTH=2 -G Abort=0 -I . nvp_pkg.sv nvp_ram_2p.sv nvp_issue_queue.sv nvp_issue_scoreboard.sv nvp_issue.sv nvp_age_pick.sv nvp_vrf_read.sv nvp_vrf_collect.sv nvp_vrf_write.sv nvp_vrf.sv nvp_trap_commit.sv nvp_trap_ctrl.sv nvp_trap.sv nvp_formal_unit.sv nvp_formal_top.sv --top nvp_formal_top
lanes: read_slang -DSYNTHESIS -DNVP_WINDOW_DEPTH=2 -G Abort=0 -I . nvp_pkg.sv nvp_ram_2p.sv nvp_issue_queue.sv nvp_issue_scoreboard.sv nvp_issue.sv nvp_age_pick.sv nvp_vrf_read.sv nvp_vrf_collect.sv nvp_vrf_write.sv nvp_vrf.sv nvp_trap_commit.sv nvp_trap_ctrl.sv nvp_trap.sv nvp_formal_unit.sv nvp_formal_top.sv --top nvp_formal_top
pdr: read_slang -DSYNTHESIS -DNVP_WINDOW_DEPTH=2 -I . nvp_pkg.sv nvp_ram_2p.sv nvp_issue_queue.sv nvp_issue_scoreboard.sv nvp_issue.sv nvp_age_pick.sv nvp_vrf_read.sv nvp_vrf_collect.sv nvp_vrf_write.sv nvp_vrf.sv nvp_trap_commit.sv nvp_trap_ctrl.sv nvp_trap.sv nvp_formal_unit.sv nvp_formal_top.sv --top nvp_formal_top
abort: read_slang -DSYNTHESIS -DNVP_WINDOW_DEPTH=2 -I . nvp_pkg.sv nvp_ram_2p.sv nvp_issue_queue.sv nvp_issue_scoreboard.sv nvp_issue.sv nvp_age_pick.sv nvp_vrf_read.sv nvp_vrf_collect.sv nvp_vrf_write.sv nvp_vrf.sv nvp_trap_commit.sv nvp_trap_ctrl.sv nvp_trap.sv nvp_formal_unit.sv nvp_formal_top.sv --top nvp_formal_top
prep -top nvp_formal_top
pdr: chformal -assert -remove c:* c:*DispatchTag* %d
read: chformal -assert -remove c:* c:*ReadAfterWrite* c:*WriteInOrder* %u c:*BankReadWrite* %u %d
write: chformal -assert -remove c:* c:*WriteOwnGroup* c:*WriteOnce* c:*WriteBehindHorizon* %u %u %d
squash: chformal -assert -remove c:* c:*HorizonMatches* c:*Squash* c:*NothingLost* c:*IssueOwnGroup* c:*Dispatch* c:*InvariantTail* c:*InvariantCommit* c:*InvariantWindow* c:*InvariantMirror* c:*InvariantStopped* c:*InvariantTrapRegistered* c:*InvariantTrapSquash* %u %u %u %u %u %u %u %u %u %u %u %d
places: chformal -assert -remove c:* c:*InvariantRecord* c:*InvariantGroupOrder* c:*InvariantReadyBits* c:*InvariantOneWriter* c:*InvariantQueue* c:*InvariantCollector* c:*InvariantUnit* c:*InvariantDone* c:*InvariantInFlight* %u %u %u %u %u %u %u %u %d
lanes: chformal -assert -remove c:* c:*ElementGroup* c:*NoGroupSkipped* %u %d
abort: chformal -assert -remove c:* c:*IssueOwnGroup* c:*DispatchFreeRecord* %u %d

[files]
../../rtl/nvp_assert.svh
../../rtl/nvp_pkg.sv
../../rtl/nvp_ram_2p.sv
../../rtl/nvp_issue_queue.sv
../../rtl/nvp_issue_scoreboard.sv
../../rtl/nvp_issue.sv
../../rtl/nvp_age_pick.sv
../../rtl/nvp_vrf_read.sv
../../rtl/nvp_vrf_collect.sv
../../rtl/nvp_vrf_write.sv
../../rtl/nvp_vrf.sv
../../rtl/nvp_trap_commit.sv
../../rtl/nvp_trap_ctrl.sv
../../rtl/nvp_trap.sv
../../dv/formal/nvp_formal_unit.sv
../../dv/formal/nvp_formal_top.sv
