.. ============================================================================
.. state_protocol.rst : model check of the channel state protocol
.. ============================================================================

===========================================
Whitebeam-GNSS Channel State Protocol Check
===========================================

1. Design
=========

The scheduler keeps each channel in one of four ownership states (INACTIVE,
IDLE, INFLIGHT, APPLY) with a STOPPING flag, and it orders the state read,
the write-back, the shadow apply and the loop assist's rate write. This
protocol is checked in Murphi before the scheduler RTL is written, with two
models at two channels and one bank of each kind.

.. table:: Models

   ============================== ==============================================
   File                           Contents
   ============================== ==============================================
   ``dv/murphi/wb_state_msg.m``   ownership messages, interleaved in any order
   ``dv/murphi/wb_state_pipe.m``  state pipeline, one rule per clock cycle
   ``dv/murphi/wb_state_rows.m``  row versions, write-back buffer and loop
                                  queue, included by both models
   ``dv/murphi/run.sh``           builds each model with rumur and ``cc -O2
                                  -mcx16``, runs it, and fails on any error
   ============================== ==============================================

``dv/murphi/run.sh`` needs the Debian package ``rumur`` and the C
preprocessor, which pastes the shared file into each model because Murphi has
no include. It builds in ``build/murphi`` and fails on an assertion, an
invariant, a liveness property, a deadlock, or a run longer than 300 s
(``MURPHI_BUDGET``). Each verifier uses every hardware thread of the machine.

Every row of a channel carries a version, counted back from the row's last
write (0 is current, 2 is two or more writes old). A state read, a loop read
and a write landing in a bank check the version of the copy they use. A
message that the receiving state does not expect is a failed assertion.

2. Message model
================

The message model has the scheduler flops of two channels, a write-back
buffer of two entries, the loop assist with its request queue, and the host.
Its rules are the messages below, and each may fire whenever its sender can
send it.

.. table:: Messages of the message model

   ========================== ===============================================
   Message                    Receiver's check
   ========================== ===============================================
   host enable                only from INACTIVE, with no work outstanding
   host row write             only to an INACTIVE channel, whose rows no other
                              unit holds
   host disable               any active state, including APPLY
   host shadow write          refused while a commit is pending
   host commit                rate group, or loop group with a change of loop
                              mode, with a target one block ahead of the head
   host arm measurement       index one block ahead of the head
   head advance               moves every lag, halts a channel at overrun
   select and state read      IDLE, no loop work, current dynamic, rate and
                              (with a commit) loop rows, forwarded or banked
   block                      INFLIGHT, the measurement latch and the dump
   visit end                  INFLIGHT, shadow apply from a live commit
   write-back lands           not INACTIVE, never older than the bank copy,
                              loop request posted only here
   loop read                  APPLY, write-back landed, current rows
   loop rate write            APPLY, no buffered rate or loop row
   ========================== ===============================================

The sizes are the smallest at which these requests collide.

.. table:: Message model sizes

   ================================= =====================================
   Parameter                         Value
   ================================= =====================================
   channels (scalarset, symmetric)   2
   overrun lag                       2 blocks, so a visit is one block
   start block ahead of the head     up to 2 blocks
   blocks between tracking dumps     1 or 2, chosen at each dump
   commit target, measurement index  1 block ahead of the head
   write-back buffer                 2 entries
   ================================= =====================================

The lag is kept relative to the head, and the commit target and the
measurement index relative to the channel's position, so the head can run
on without bound. The model leaves out the following.

* Config, secondary and shadow rows carry no version. Only the host writes
  them, in one transfer.
* A commit selects one group. The epoch adjust is part of the dynamic row,
  which every write-back writes anyway.
* Commits and measurements are not explored together. They touch disjoint
  state except at a disable, which handles both in one step.
* Multi-block visits (the pipeline model has them).
* Host reads, which return the bank copy and change nothing.
* The code and carrier halves of the measurement latch. One latch is taken
  at the block that holds the index.

3. Pipeline model
=================

The pipeline model is cycle by cycle. Select, state read and setup each hold
one visit, the issue stage issues one block a cycle, and a visit's last block
reaches the write-back six cycles after it issued (B1 to B5, then the
write-back). A rule is one clock cycle, and its parameters are the inputs of
that cycle: one host command, the head moving, whether the issued block holds
a tracking dump, whether it is the last complete block, and which of two
eligible channels has the older position.

The bank ports follow one priority order per cycle.

.. table:: Bank port use in one cycle

   ========= ================================ ==================================
   Priority  Access                           Banks
   ========= ================================ ==================================
   1         state read                       dynamic, rate, loop with a commit
   2         write-back buffer, oldest entry  dynamic, and the rows of an apply
   3         loop read or loop rate write     rate and loop
   ========= ================================ ==================================

A state read that cannot move on to setup is issued again in the next cycle.
The write-back buffer lands in any cycle without a state read. The loop
assist serves its queue in arrival order, reads the rate and loop rows,
computes for two cycles and writes both rows.

.. table:: Pipeline model sizes

   ================================= =====================================
   Parameter                         Value
   ================================= =====================================
   channels                          2
   blocks per visit                  up to 2
   write-back buffer                 2 entries
   loop computation                  2 cycles
   ================================= =====================================

The model leaves out the commit target (a commit pending at the state read
applies at the visit's dump, and the target rule is in the message model),
the measurement, host bank writes (the host writes only INACTIVE channels,
and AHB-Lite completes that write before the next command), the overrun halt
(it takes the steps of a disable), and ring positions (a channel has blocks
pending or not, and the deadline order is an input).

4. Checks
=========

Both models check the same four kinds of property.

.. table:: Properties

   ============ ==============================================================
   Kind         Check
   ============ ==============================================================
   ownership    one visit per channel; INFLIGHT exactly while the engine holds
                the channel; the loop works only on APPLY channels; engine and
                loop never both hold a rate or loop row; an INACTIVE channel
                has no visit, write-back, loop work or commit; one access per
                single-port bank per cycle (pipeline model)
   data         a state read gets the current dynamic, rate and loop rows; a
                landing write is never older than the bank copy; banks at rest
                hold the last write; a commit applies once, from a current
                shadow copy
   order        the loop reads only after the dump visit's write-back,
                including any shadow apply, has landed; APPLY always has a
                landing or loop work outstanding
   progress     message model: from every state the disable completes, APPLY
                is left and the measurement completes (reachability); pipeline
                model: no cycle passes without a select while a channel is
                eligible, a disable completes within 11 cycles, APPLY lasts
                at most 11 cycles
   ============ ==============================================================

The progress bounds of the pipeline model are the smallest values that pass
at these sizes, so one cycle more of delay anywhere fails them. At two
channels the select bound is never stressed. The visit bound for many
channels is a SymbiYosys proof.

5. Results
==========

Both models pass. The figures below are from one run of ``run.sh`` on an
8-thread machine that other jobs were sharing.

.. table:: States explored

   ================ ============ ============== ==========
   Model            States       Rules fired    Run time
   ================ ============ ============== ==========
   wb_state_msg     1,034,230    6,029,455      24 s
   wb_state_pipe    416,563      10,968,166     14 s
   ================ ============ ============== ==========

6. Findings and decisions
=========================

The models found the following faults in the rules as first written, and
the writer had to decide the points that follow them. Each is a rule for the
scheduler RTL.

6.1 A commit while STOPPING must be refused
--------------------------------------------

A disable cancels a pending commit when it is requested. A commit that the
host writes after the disable and before the channel is INACTIVE was
accepted, because the specification refuses a commit only for an inactive
channel, a pending commit, a zero mask or a past target. The channel then
became INACTIVE with the commit pending, so ``STATUS.COMMIT`` stayed set,
every shadow write was refused, and the commit would apply after the next
enable to a new configuration. A commit to a STOPPING channel gets an ERROR
response.

6.2 A measurement armed before a channel's start block
------------------------------------------------------

Arming is refused unless the index is ahead of every band's head, but a
channel may be enabled with a start block up to 2,048 blocks ahead of the
head. Such a channel with its start after the index never crosses it, never
latches and is never disabled, so ``irq_meas`` never rises. Arming writes
the record of such a channel as missed at once.

6.3 A channel in APPLY is not eligible
--------------------------------------

Where a visit may start in APPLY, it starts before the dump visit's
write-back has landed, and the landing then meets a channel in flight. Where
it starts after the landing but before the loop's rate write, its blocks use
the old rate words although the new words take effect from the first block
after the dump block, so results depend on the schedule. The chosen rule is
the simplest correct one: a channel in APPLY is not eligible until the
loop's rate write has landed (or, in software-loop mode, APPLY is not
entered).

6.4 Decisions
-------------

* A disable that meets a dump visit's write-back still in the buffer lets it
  land but posts no loop request, and the channel leaves APPLY at the
  landing. Without this the channel stays in APPLY and the disable never
  completes.
* A loop request counts as started once the loop assist has taken it from
  the queue. A disable then waits for its rate write.
* The write-back reads the commit flag live. A disable after the state read
  cancels the commit, and the write-back does not apply it. The commit
  clears in the write-back that applies it. Where it stays set until that
  write-back lands, a revisit that is forwarded the state reaches its next
  dump and applies the commit again.
* A commit whose target lies before a future start block applies at the
  channel's first tracking dump.
* Forwarding covers every row the write-back carries. In software-loop mode
  a channel is IDLE as soon as a dump write-back with a rate apply enters the
  buffer, and its next state read must take the applied rate row from the
  buffer.
* The loop mode after a loop-group apply decides whether that dump posts a
  loop request, and the loop uses the new coefficients for that dump.
* The state read has priority over the write-back buffer at the bank ports,
  and a landing waits for a cycle without a state read. A write-back buffer
  of one entry never overflowed at two channels (checked with a depth of 1).
  The RTL uses two entries and asserts that the buffer never overflows.
* At two channels forwarding is needed only because select, state read and
  setup each hold their own visit. With a front end that holds one visit at
  a time, the buffer always lands before the next state read of the same
  channel. At three channels a third channel's state read can hold the
  landing back, so the RTL needs forwarding in either case.
* In the interface specification the ownership table describes APPLY as a
  dump write-back that has not landed. APPLY lasts until the loop's rate
  write has landed, as its loop assist section says, so the table needs the
  same wording.

The loop's handling of a shadow rate word at the same dump (the shadow word
wins and the loop re-seeds its integrator from it) is arithmetic, and the
reference model checks it. The models check only that the loop reads the
row after the apply has landed.

7. Planted faults
=================

Each check was shown to be able to fail by planting one protocol fault in a
copy of a model and running it. The plants are not in the models.

.. list-table:: Planted faults and the check that caught each
   :header-rows: 1
   :widths: 45 40 15

   * - Fault
     - Caught by
     - States
   * - msg: loop request posted when the write-back enters the buffer
     - loop read before the write-back landed
     - 2,723
   * - msg: visit allowed in APPLY
     - dump write-back landed outside APPLY
     - 7,066
   * - msg: disable completes without waiting for loop work
     - invariant, inactive channel holds nothing
     - 11,340
   * - msg: arming without the missed record of 6.2
     - armed channel already past the index
     - 35
   * - msg: commit accepted while STOPPING
     - invariant, inactive channel holds nothing
     - 8,589
   * - msg: commit cleared when its write-back lands
     - commit applied twice
     - 79,535
   * - msg: a stopping channel's dump write-back lands and APPLY is not left (APPLY invariant removed)
     - deadlock
     - 247,551
   * - msg: disable not completed after the loop's rate write
     - deadlock, and with deadlock detection off the liveness property disable completes
     - 1,045,135
   * - pipe: no forwarding
     - state read got a stale dynamic row
     - 76,265
   * - pipe: forwarding of the dynamic row only
     - state read got a stale rate row
     - 92,175
   * - pipe: loop request posted when the write-back enters the buffer
     - engine and loop both write a row
     - 92,521
   * - pipe: write-back lands in a state read cycle
     - two accesses to a single-port bank in one cycle
     - 5,559
   * - pipe: select waits for the issue stage
     - eligible channel not selected in time
     - 564
   * - pipe: loop computation of 3 cycles
     - APPLY not left in time
     - 382,399
   * - pipe: APPLY bound of 10 cycles
     - APPLY not left in time
     - 372,960
   * - pipe: disable bound of 10 cycles
     - disable not completed in time
     - 129,827

The invariants that tie INFLIGHT to the engine's visit, the loop to APPLY,
and an armed channel to an active one were not made to fail one by one.
Each of the plants above that breaks the ownership order trips an earlier
check first.

8. Test cases from the counterexamples
======================================

Each counterexample is a scheduler test. The unit and top-level tests take
these names.

.. table:: Counterexample-derived tests

   ====================================== ============================================ ============================================
   Test                                   Stimulus                                     Expected outcome
   ====================================== ============================================ ============================================
   sched_cx_disable_during_apply          hardware loop; a tracking dump while the     the unstarted loop request is cleared, the
                                          loop queue is busy with another channel;     channel is INACTIVE without a loop write;
                                          disable, then re-enable with a new           after re-enable no row of the new
                                          configuration                                configuration changes at the old dump
   sched_cx_disable_loop_in_service       disable while the loop computes for the      STOPPING stays set until the loop's rate
                                          channel                                      write lands, then INACTIVE
   sched_cx_disable_before_landing        disable in the cycle after a dump visit's    no loop request is posted for the dump,
                                          write-back enters the buffer                 INACTIVE after the landing
   sched_cx_disable_in_front_end          disable in the cycle after the channel is    the visit issues no block, its write-back
                                          selected                                     lands, then INACTIVE
   sched_cx_disable_cancels_commit        commit pending at the state read of the      the write-back applies nothing, the rate and
                                          visit that holds the target dump; disable    loop rows keep their old words
                                          before that visit's last block
   sched_cx_commit_while_stopping         disable, then a commit before INACTIVE       the commit gets ERROR; after INACTIVE
                                                                                       ``STATUS.COMMIT`` is clear and a shadow
                                                                                       write is accepted
   sched_cx_commit_exactly_once           software loop; commit at the next dump;      applied at that dump only; a shadow write
                                          revisit forwarded before the landing,        after the apply's write-back is accepted
                                          through a second dump
   sched_cx_commit_before_future_start    enable with a start block two blocks ahead;  the commit applies at the channel's first
                                          commit whose target is one block ahead       tracking dump
   sched_cx_visit_during_apply            hardware loop; a dump visit; head moves so   the channel is not selected until the
                                          the channel is eligible again at once        loop's rate write lands; its next block
                                                                                       uses the new words
   sched_cx_loop_after_landing            hardware loop; rate-group commit at a dump   the loop reads the rate row only after the
                                          while a state read holds the ports           apply has landed, and its output keeps the
                                                                                       shadow words
   sched_cx_forward_dynamic               two channels; a visit ends one cycle after   the revisit's state read takes the buffered
                                          the other channel's state read; revisit at   dynamic row
                                          once
   sched_cx_forward_rate_after_apply      software loop; rate-group commit applied at  the revisit uses the applied rate words
                                          a dump; revisit while the write-back is
                                          buffered
   sched_cx_read_blocks_writeback         a state read in the cycle a write-back could no bank sees two accesses in one cycle; the
                                          land                                         write-back lands in the next free cycle
   sched_cx_mode_switch_at_dump           loop-group commit from hardware to software  no loop request for that dump; the reverse
                                          loop at a dump, and the reverse              switch posts one that uses the new
                                                                                       coefficients
   sched_cx_simultaneous_dumps            two hardware-loop channels dump in           each loop request is served in arrival
                                          consecutive visits                           order; APPLY lasts at most the landing,
                                                                                       the queue wait and one loop computation
   sched_cx_meas_future_start             a channel enabled with its start block after its record is written as missed when the
                                          the measurement index; arm                   measurement is armed, and ``irq_meas``
                                                                                       rises when the other channels latch
   ====================================== ============================================ ============================================

The tests that need the measurement unit (``sched_cx_meas_future_start``)
or the hardware loop run at the top level with those units in place.
