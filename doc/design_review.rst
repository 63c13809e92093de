.. ============================================================================
.. design_review.rst : findings of the design reviews and their fixes
.. ============================================================================

===========================
Angelica-IOCB Design Review
===========================

1. Architecture Review
======================

The architecture was reviewed before design work by engineers who had no part
in it and were given only the requirements and the plan. Each finding below
comes with a failing case. Severity is high where the case loses or corrupts
data, hangs the bridge or misses a target, and medium otherwise. The protocol
models are described in section 12 of the interface specification, and
every model configuration named below passes ``make model``.

=== ============================================================================================================================================================================================================================== ======== ================================================================================================================================================================= ================================================================================================================================
No. Failing case                                                                                                                                                                                                                   Severity Fix                                                                                                                                                               Covered by
=== ============================================================================================================================================================================================================================== ======== ================================================================================================================================================================= ================================================================================================================================
1   A same-line write starts its lookup, and the older record's ``COMP`` frees that record in the second lookup cycle. The new write waits behind a record that is gone, and the strict stream stops.                              high     The lookup bypass also drops a hit on a record that ends or is reallocated during the lookup.                                                                     pipeline model, test_same_line_write_meets_comp, test_lookup_hit_ends_in_second_cycle
2   The home drops a core's dirty data when it grants ``GRANT_FULL``. A snoop then cancels the grant, and the next reader gets stale memory.                                                                                       high     The home makes its copy current before any grant and changes the line only by the bytes of a ``COMMIT``.                                                          message model msg_snoop (no lost dirty data), test_phantom_dirty_lines_random
3   Two bridges each hold one of the two home resources with a younger write, and both heads are retried. No grant ever ends, so no credit grant is sent.                                                                          high     A home with a retried request waiting and no free resource snoops a granted line to reclaim one and keeps it for the credit grant.                                message model msg_retry (deadlock), test_head_retry_resource_reclaim, test_both_heads_retried_resources_held
4   A cancelled grant's re-request on REQ.W reaches the home before ``CANCELLED`` on RSP.S. The home grants again and then applies the cancel, which leaves two owners.                                                            medium   The home holds a bridge's request for a line until that bridge's ``SNP_RSP`` for the line has arrived.                                                            message model msg_snoop (one live grant per line), test_snoop_rsps_starved, test_rerequest_overtakes_cancelled
5   An all-zero-mask write retires at once and wakes a third write to the same line, whose request overtakes the first write's ``COMMIT``.                                                                                         medium   A line that retires without fabric traffic ends only once its predecessor has ended.                                                                              test_full_empty_full_same_line
6   A write gets ``ERROR`` or passes the retry limit, no ``COMP`` comes, and the next write to the line waits forever. Freeing the record at tracker retirement is wrong too, because a late grant can still arrive.               high     A record ends only on the listed ending events, never on tracker retirement.                                                                                      message model msg_retry and msg_fault (deadlock, drained state reachable), test_error_then_same_line_write
7   Data write D fails, software clears containment, and flag write F, accepted before the clear, then commits OKAY. The flag is visible without its data.                                                                         high     Containment is a window of strict sequence numbers, kept in the ordering engine.                                                                                  message model msg_fault (containment clear), test_contain_clear_with_writes_waiting
8   Containment wants to cancel a granted line while REQ.W has no credits, and a snoop arrives. ``CANCELLED`` followed by ``CANCEL`` releases the grant twice, and ``RELEASED`` makes the home wait for a commit that never comes. medium   A snoop drops a ``CANCEL`` not yet presented and answers ``CANCELLED``.    ``RELEASED`` makes the home wait for the ``COMMIT`` or ``CANCEL`` that ends the grant. message model msg_fault (unexpected CANCELLED), test_snoop_meets_queued_cancel, test_snoop_drops_queued_cancel
9   A FIXED strict burst is answered without making a line, its sequence number never retires, and a read behind it waits forever.                                                                                                 medium   A rejected burst makes one zero-mask line with the error and last flags.                                                                                          test_fixed_write_then_read
10  A timed-out record keeps its links, and a late ``ERROR`` or ``COMP`` changes a B slot that a new transaction has taken.                                                                                                        medium   A timed-out record becomes an orphan without tracker or B-slot links. A timed-out read tracker stays allocated until its late response.                           message model msg_fault (timeout with late responses), test_late_response_after_timeout
11  Single-line reads behind single-line strict writes wait about 90 cycles each, and a 32-entry AR queue caps the mix at 0.96 lines per cycle.                                                                                    high     The AR queue holds 128 entries in a RAM.                                                                                                                          test_mix_throughput_single (make test)
12  One-line AWs hold a B slot for about 180 cycles, and 128 slots leave no margin at 0.6 AWs per cycle.                                                                                                                           medium   256 B slots.                                                                                                                                                      test_mix_throughput_single and test_mix_throughput_single_long_comp (150-cycle ``COMP``, make test)
13  Continuing one ID in the R generator through the round robin and list tables takes about 3.6 ns of a 2.6 ns cycle.                                                                                                             high     The current list's head and next two lines are registered and fetched one step ahead. Only an ID switch may cost a cycle.                                         test_read_throughput (make test), make synth (read unit +1,035 ps setup slack at the slow corner before placement)
14  The commit selection through two serial 128-wide age-matrix reductions takes about 2.4 ns of 2.6 ns.                                                                                                                           medium   The oldest and second-oldest uncommitted trackers are registered, and the selection uses them.                                                                    test_write_throughput (make test), make synth (ordering unit +849 ps setup slack at the slow corner before placement)
15  The two 8 KiB SRAM macros named in the requirements are single-port and half a line wide, which gives one line access per cycle where two per buffer are needed.                                                               decision Each 8 KiB buffer is built from eight 1R1W register-file macros, which keeps the capacity and gives a line-wide write port and read port.                         test_write_throughput, test_read_throughput (make test)
=== ============================================================================================================================================================================================================================== ======== ================================================================================================================================================================= ================================================================================================================================

2. Second Review
================

The fixed architecture was reviewed again for cases where requests meet on
the same state. The cases and their fixes are listed below.

=== ======================================================================================================================================================= ======== ========================================================================================================================================================== ==========================================================================================================================================================================================
No. Failing case                                                                                                                                            Severity Fix                                                                                                                                                        Covered by
=== ======================================================================================================================================================= ======== ========================================================================================================================================================== ==========================================================================================================================================================================================
16  A relaxed data write fails and a strict flag write behind it commits OKAY, because only strict failures opened containment.                             high     Every failed line opens containment. A failed relaxed line retires only as the head and opens the window at the committed strict sequence plus one.        message model msg_fault (second write of bridge 0 relaxed), test_relaxed_fail_then_strict_flag
17  The home granted a line without invalidating a core's shared copy. The core then reads the new flag from the home and the stale data from its own copy. high     Before any grant the home invalidates every other copy. The ``COMMIT`` messages of one bridge become visible in DAT.O order.                               message model msg_snoop (no stale shared copy, strict order at the home), test_two_commits_queued_on_dato, no top-level test of the invalidation, which is not visible at the bridge ports
18  One side leaves reset earlier and returns its initial credits while the other side is still in reset. The credits are lost and the lane never sends.    high     Initial credits are returned only after the peer's ``fab_link_active`` is seen.                                                                            test_reset_skew_home_late, test_reset_skew_link_late, test_reset_skew_home_first
19  A retried write is failed by containment, and its record waits for a credit grant that it will never use, so it never ends.                             high     A failed line with no grant and no request outstanding ends after its predecessor. A retried failed line spends its reissue and cancels the grant.         message model msg_retry (deadlock with containment), test_contained_retry_ends_record
20  After the containment clear, every read fails until a new strict write arrives, because its stamp equals the last number of the window.                 medium   Each AR records a 1-bit epoch at acceptance, and the closed window fails only reads of the epoch before the clear.                                         message model msg_fault (read after clear), test_read_after_contain_clear
=== ======================================================================================================================================================= ======== ========================================================================================================================================================== ==========================================================================================================================================================================================

3. Architecture Changes
=======================

The changes below were made to the architecture after the two reviews above.
Each row gives the case that led to the change. The cell counts of row 21
come from ``make age-area``, a generic Yosys mapping of the age matrix alone
at 128 entries, run on the revision before and after the change.

=== ================================================================================================================================================================================================================================================================================================================================ ======== ===================================================================================================================================================================================================================================================================================================================================================================== =========================================================================================================================================================================================================================================================================================================
No. Case                                                                                                                                                                                                                                                                                                                             Severity Fix or decision                                                                                                                                                                                                                                                                                                                                                       Covered by
=== ================================================================================================================================================================================================================================================================================================================================ ======== ===================================================================================================================================================================================================================================================================================================================================================================== =========================================================================================================================================================================================================================================================================================================
21  The age matrix kept both triangles, 16,384 flops where 8,128 carry the order, and ran a second oldest and second-oldest pick for relaxed lines, which have no order among themselves. It mapped to 180,989 cells.                                                                                                                decision One triangle is stored and the other is wired as its complement. The relaxed candidate comes from a round robin over the ready relaxed lines that moves on every cycle. The head, the forced commit and the select loop are unchanged. The age matrix maps to 98,300 cells.                                                                                           make formal, unit tests of the ordering engine, test_relaxed_passes_strict, test_strict_never_passes, test_random_mixed (full and reduced sizes), test_write_throughput (make test), make age-area
22  A read stamped in a failed window still waits at the gate when the window is cleared and a second window opens, and it is answered OKAY. A read that waits across two clears finds its 1-bit epoch equal again and is answered OKAY. Either read returns data older than a strict write accepted before it that never committed. high     Every window that was open at a read's acceptance or opened later is counted. The gate keeps the first numbers of the windows of the current and the previous read epoch, which also cover every later window because first numbers never decrease. A clear that finds reads of the previous epoch still waiting holds AR acceptance until they have passed the gate. test_read_waits_across_two_windows, test_read_waits_across_two_clears, message model msg_fault and msg_tworead
23  The head's ``GRANT`` and a younger line's ``GRANT_DATA`` arrive in one cycle, and another ``GRANT_DATA`` follows in the next. ``GRANT_DATA`` holds the one grant port into the ordering engine, so a snoop that arrived with the head's ``GRANT`` is decided while that grant still waits, and is answered ``CANCELLED``.        high     A grant still waiting when the snoop decision meets its record travels with the snoop query, and the ordering engine counts it as granted. The head is forced to commit and answers ``RELEASED``. Only the record's own ``GRANT_DATA`` still takes the grant port. A line still merging counts as granted too, and its forced commit waits for the merge.             test_head_grant_pair_snoop, unit tests head_grant_pair_snoop and merging_forced, order proof of ``make formal`` (a forced line retires forced and never commits before its merge done), assertions a_head_snoop_not_cancelled (merge window included), a_relaxed_snoop_not_cancelled and a_forced_commits
24  Four snoops are in the unit and the lowest done slot always sends first. A steady stream of quick answers through the low slots holds back an answer in a high slot without bound, past the 16-cycle limit.                                                                                                                      medium   Answers leave in decision order from a ring of ``RX_CREDITS`` slots, and a SNP credit returns only with an answer, so an answer waits for at most seven others.                                                                                                                                                                                                       test_snoop_bound_full_fifo, test_snoop_bound_random, unit test snoop_forced_stream, assertions a_snoop_port_bound and a_snp_answer_bound
25  AWREADY, WREADY and ARREADY are the AND of a skid-buffer flop with the synchronized reset and other flops. The reset net becomes a data input of a port output, and the readies do not leave a flop as section 2 of the interface specification requires.                                                                        medium   Each ready is a flop in its skid buffer, cleared by the reset and loaded from the next cycle's room and the caller's next-cycle state. The W owed count takes the AW beat count from a register, so WREADY only selects between two precomputed counts.                                                                                                               test_reset_under_traffic, test_quiesce_by_pin, test_quiesce_with_aw_waiting, output driver check of make synth and make synth-reduced
26  A read is ordered but cannot leave the AR queue (read trackers full, RREADY low) while more than 32,768 strict AWs are accepted and committed. Compared modulo 2^16, the committed sequence then looks older than the stamp, the read is judged unordered again, a later window can fail it, and a_gate_ordered fires.           high     AWREADY is held while the accepted strict sequence is 2^14 or more ahead of the stamp of the oldest read in the AR queue (section 5.1 of the interface specification). The read engine flags the sequence one strict AW short of the hold, so the AW that reaches the limit still sets the next AWREADY. A held AW waits only for reads behind accepted strict AWs.   test_read_waits_across_sequence_wrap, assertions a_stamp_distance, a_commit_stamp_distance and a_aw_seq_hold
27  A containment window stays open while more than 32,768 strict AWs are accepted and fail. A later strict line then compares below the window's first number and commits OKAY while the window is open, and a read stamped above that number is answered from the fabric.                                                          high     The same hold also counts an open window's first number minus one, so at most 2^14 strict AWs enter a window before it is cleared. A closed window's numbers stay within 2^14+1 of the stamps they meet, because the window was bounded while it was open.                                                                                                            test_long_open_window, assertion a_window_distance
28  A write is retried, and its credit grant comes only after more than 32,768 AWs, most of them relaxed, have been accepted. A request retried meanwhile then compares modulo 2^16 as older than the write, and the bridge reissues it first, against rule 6 of the fabric protocol.                                                medium   AWREADY is held where the next AW would open a new quarter of the AW count (2^14 AWs) while a request whose age lies in the quarter before is pending (section 3.7 of the interface specification). Every age that rule 6 compares then lies less than 2^15 behind the count. Requests that wait without a retry, behind a slow grant or completion, are bounded too. test_retry_waits_across_age_wrap, test_age_hold_read_behind_strict, test_age_hold_unanswered_write, test_age_hold_chained_write, assertion a_retry_age_span
29  After a lack of RSP.S credits, a home that spends every SNP credit as soon as it comes back keeps eight snoops in the snoop FIFO and twelve in the snoop unit, because a SNP credit was returned when its snoop left the FIFO. Each later snoop then waits 18 to 19 cycles at one answer per cycle, although DAT.O and RSP.S     high     A SNP credit is returned with the snoop's SNP_RSP (section 3.2 of the interface specification), so no more than RX_CREDITS snoops are inside the bridge. The admission limit of the snoop unit could no longer bind and was removed, the answer ring holds RX_CREDITS snoops, and the snoop FIFO became one register stage of the same latency. Section 6 conditions  test_snoop_bound_after_rsps_lack, test_snoop_bound_lack_random, test_snoop_bound_scarce_dato, test_snoop_bound_full_fifo, test_snoop_bound_random, assertions a_snoop_port_bound, a_snoop_port_held and a_snoop_port_order, snoop bound proof of make formal
    have credits again.                                                                                                                                                                                                                                                                                                                       the bound on the bridge's own DAT.O and RSP.S counters, which section 3.2 gives in terms of the ports.
30  A strict one-beat write with all strobes low becomes the head while forced commits of younger relaxed lines wait for DAT.O credits. The commit select gave every cycle to a pending forced commit, even one that could not go, so the head, which needs no credit, did not retire and a_head_commit_bounded fired.               high     A forced commit takes the select only while a DAT.O credit is free. Otherwise the head and then the relaxed pick are judged as if no commit were forced (section 4.3).                                                                                                                                                                                                test_empty_head_forced_commits, test_failed_head_forced_commits, test_empty_head_forced_random, unit test head_needs_no_credit, assertions a_free_head_without_credit and a_head_commit_bounded, head bound proof of make formal
31  A DAT.O lack ends with seven forced commits pending, and the oldest snoop's line sits on the write tracker of the highest index. Forced commits were picked lowest index first while answers leave in decision order, so every answer waits for the oldest snoop's commit, which goes last, and a snoop that arrives as the lack high     Forced commits are selected in the order of the snoop decisions that forced them, from a queue of RX_CREDITS entries (section 4.3), the order in which their answers leave.                                                                                                                                                                                           test_snoop_bound_queued_forced, test_snoop_bound_queued_random, unit test forced_decision_order, assertions a_forced_decision_order and a_snoop_port_bound, snoop bound proof of make formal
    ends is answered 19 to 20 cycles later with credits in every cycle. Found by the snoop bound proof after the change of row 29.
=== ================================================================================================================================================================================================================================================================================================================================ ======== ===================================================================================================================================================================================================================================================================================================================================================================== =========================================================================================================================================================================================================================================================================================================

4. Review of the Changes
========================

The specification changes of section 3 were reviewed against the
requirements and the changed parts of the specification alone, without the
rest of the design. The faults found, and their outcomes, are listed below.
Cases were also worked through for the relaxed round robin, the ready flops at
reset and head protection, and no fault was found there. Rows 26 to 28 came
later and have not had this review.

=== ============================================================================================================================================================================================================================================================= ======== ============================================================================================================================================================================================ =================================================================================
No. Failing case                                                                                                                                                                                                                                                  Severity Fix or outcome                                                                                                                                                                               Covered by
=== ============================================================================================================================================================================================================================================================= ======== ============================================================================================================================================================================================ =================================================================================
R1  Reads wait at the gate with RREADY low while windows open and clear four times, and a clear during an AR hold does not lengthen it. A read accepted before the second clear could then need a window older than the two the gate keeps, and be answered OKAY. high     The read epoch advances once per AR hold, and the gate keeps the windows of the current and the previous epoch, so waiting reads come from at most two epochs. The case was run, not proved. test_read_held_across_three_clears
R2  A read is ordered but stays in the AR queue (RREADY low, read trackers full) while more than 32,768 strict writes commit. The committed sequence then compares as older than the read stamp, the read looks unordered again, and a later window can fail it.  high     Fixed by row 26, which holds every AW while the accepted strict sequence is 2^14 or more ahead of the oldest stamp in the AR queue.                                                          test_read_waits_across_sequence_wrap, assertions a_stamp_distance and a_commit_stamp_distance
R3  A failure while a window is open, or a line of a closed window that fails after the clear, was not specified. Reopening a window there would undo the clear.                                                                                                  medium   Section 8.3 states that neither opens a window. The bridge already behaved so.                                                                                                               test_failure_while_window_open, test_error_after_clear, message model msg_contain
R4  A window opening and a clear in one cycle had no stated outcome.                                                                                                                                                                                              medium   Section 8.3 and section 7 state that the clear sees the window as it was at the start of the cycle, so the new window stays open.                                                            test_window_opens_with_clear (sweep, hits cover point c_open_meets_clear once), assertion a_open_survives_clear
R5  quiesce_req_i rises while AWVALID is high. The registered AWREADY can still accept an AW in the next cycle, and the acknowledge does not name the input stages.                                                                                               medium   Section 9.1 of the interface specification now gives the edge R at which the request is first sampled as the last AW and AR acceptance edge for both sources, the release edge D, and what   test_quiesce_request_meets_valid, test_quiesce_ack_waits_for_inputs, assertions a_quiesce_last_accept and a_quiesce_ack_drained, test_quiesce_by_pin, test_quiesce_by_register, test_quiesce_with_aw_waiting
                                                                                                                                                                                                                                                                           the acknowledge waits for. An AW or AR taken at R is carried out in full. The input stages were already covered, because B-slot credits run from AW acceptance to B and the AR queue counts
                                                                                                                                                                                                                                                                           its skid buffer. Reading the idle path showed that a snoop just handed from the fabric engine to the snoop unit was hidden for one cycle by the unit's registered idle bit, so the
                                                                                                                                                                                                                                                                           acknowledge could rise with that snoop unanswered. The acknowledge now needs the request on three edges in a row and idle on the last two, and falls at D, so it is never high with AWREADY
                                                                                                                                                                                                                                                                           or ARREADY.
=== ============================================================================================================================================================================================================================================================= ======== ============================================================================================================================================================================================ =================================================================================

5. Review of the Age Hold
=========================

The age hold of section 3.7 of the interface specification replaced a hold
that bounded only retried requests. The changed specification was reviewed
against the requirements alone, without the RTL or the tests. The faults
found, and their outcomes, are listed below. Cases worked through without a
fault include the arithmetic of section 3.7, the count wrapping past 2^16, W
beats and B slots, the sequence hold and quiesce together with the age hold,
reset in mid-hold, retry limits of 0 and 15, orphans and late responses,
reads answered by containment, WRAP bursts, same-line chains, two bridges
and timeouts disabled.

=== ============================================================================================================================================================================================================================================================================================================================================================= ======== ====================================================================================================================================================================== =======================================================================
No. Failing case                                                                                                                                                                                                                                                                                                                                                  Severity Fix or outcome                                                                                                                                                         Covered by
=== ============================================================================================================================================================================================================================================================================================================================================================= ======== ====================================================================================================================================================================== =======================================================================
H1  After reset a read of age 0 is retried and its credit grant is slow. Relaxed AWs 1 to 32,767 are accepted and AW 32,768 is held. A read of age 32,767 of another ID returns data, and the master takes it only after the B of the held AW, as the rule of section 5.1 then allowed. The first read's beat can never be shown, so neither channel moves again. high     Section 2.2 now forbids a master to make RREADY wait for the acceptance or the B of any AW that the bridge has not yet accepted, and sections 3.7 and 5.1 refer to it. no test, because the case needs a master that breaks the rule
H2  A retried read times out while its credit grant is withheld, and its SLVERR beat is taken. The table of section 3.7 ended the read there, although section 8.2 keeps its tracker, and so its age, until the reissue is answered. A write retried 39,995 AWs later would compare as older.                                                                     medium   A read is pending until every read tracker of it is freed, which for a retried line that timed out waits for the answer to its credited reissue.                       assertion a_retry_age_span in every test, no directed test of this case
H3  An AW and an AR accepted in one cycle share an age, as do reads with no AW between them and the lines of one AW. With both retried and one credit grant, the reissue order was not given.                                                                                                                                                                     medium   Section 3.7 gives the order of equal ages: writes before reads, and otherwise free. Section 7 lists the case.                                                          no test of the write-first order, the age hold tests accept equal ages in either order
H4  The test plan row of test_retry_waits_across_age_wrap still gave the hold point of the replaced rule, which 2^14+8 AWs no longer reach.                                                                                                                                                                                                                       medium   The row and the test follow section 3.7.                                                                                                                               test_retry_waits_across_age_wrap
H5  The walker takes an AW from a full input stage while the count stands at 32,767 with an older read pending. Section 4.1 said AWREADY is then high in the next cycle unless a rule of section 4.1 holds it, while section 3.7 holds it low.                                                                                                                    medium   Section 4.1 now refers to the full list of AWREADY cases in section 2.2.                                                                                               test_aw_ready_with_w_held and the age hold tests
H6  A zero-mask strict line behind a strict line that waits for its grant was said to end when its last beat is accepted, where sections 4.2 and 4.3 end it when it retires as the head.                                                                                                                                                                          medium   Section 3.7 ends it when it retires and its predecessor has ended. The hold is the same either way, because the older line stays pending.                              no test, the ports show no difference
=== ============================================================================================================================================================================================================================================================================================================================================================= ======== ====================================================================================================================================================================== =======================================================================

6. IOMMU Architecture Review
============================

The architecture of Angelica-IOMMU was reviewed before design work by a
reviewer who had no part in it and read only the requirements, the plan and
the port rules of the bridge. Each finding below comes with a failing case
and was checked against the plan, which now carries the fix. Severity is high
where the case misdirects or loses data or hangs the IOMMU, and medium
otherwise. The sections named in the table are those of the Angelica-IOMMU
Interface Specification. Each covering test passes in ``make test`` and each
model configuration in ``make model``.

=== ============================================================================================================================================================================================================================================================================================================================================================================================ ======== ============================================================================================================================================================================================================================ ======================================================================================================================================================================================================================================
No. Failing case                                                                                                                                                                                                                                                                                                                                                                                 Severity Fix                                                                                                                                                                                                                          Covered by
=== ============================================================================================================================================================================================================================================================================================================================================================================================ ======== ============================================================================================================================================================================================================================ ======================================================================================================================================================================================================================================
I1  The downstream port interleaves IDs. A slow 64-beat read of ID 1 is in progress when a read of ID 2, with no older ID 2 read outstanding, faults and its local burst becomes ready. With source switches allowed only after RLAST, the R multiplexer waits inside the ID 1 burst while the next downstream beat is a younger ID 2 beat held behind the local burst, and neither moves again. high     The R multiplexer may switch sources at any beat, and the beats of one ID are never interleaved (section 6.4, Responses).                                                                                                    test_i1_interleaved_read_faults, and review_i1_interleave of the response unit bench
I2  The IOTLB is full and the entry of device 3, page P, is the replacement victim. A read hits that entry in its compare cycle while a walk of device 9 fills the same entry, and in the next cycle the read takes device 9's PA, so device 3 reads device 9's memory.                                                                                                                          high     A fill never replaces or removes an entry that a lookup has matched and not yet used, and waits a cycle instead (section 5.1, IOTLB).                                                                                        test_i2_fill_meets_hit at reduced and full size, assertions a_selected_tag_aw and a_selected_tag_ar, and the invalidation model (inv_read, inv_write), which also showed that a fill must spare an entry matched in its own cycle
I3  A walk that began before a DEVICE_IOVA command fills the IOTLB in the cycle the command runs. The command clears only entries valid at the start of that cycle and the epoch has not flipped yet, so the stale entry survives and an access after completion reaches the old PA.                                                                                                             high     No fill is written in the cycle a command runs, and a walk of the old epoch fills no cache (section 7.2, Epoch and completion).                                                                                              invalidation model (inv_read, inv_write) with its deliberate bugs, test_i3_walk_ends_in_command_cycle
I4  The OKAY of write X on ID 7 returns and waits in the upstream output register behind a B of another ID. The forwarded count of ID 7 has already dropped to zero, so a younger write Y on ID 7 that faults gets no older response to wait for, and its SLVERR leaves before X's OKAY.                                                                                                         high     A forwarded response stays ahead of a younger local response of its ID until its upstream handshake (section 6.4, Responses).                                                                                                test_i4_b_held_younger_fault, test_i4_r_held_younger_fault, review_i4_b and review_i4_r of the response unit bench. The proof of per-ID response order is not written yet
I5  A NIC writes a buffer and then a strict completion entry. The buffer write faults at stage 2 and is terminated, while the completion entry hits, is forwarded and becomes visible, so the host reads old buffer contents behind a valid completion.                                                                                                                                          high     A write terminated by a fault contains its device. Later writes and reads of the device are terminated until software clears it, in a table of 8 devices that falls back to every device when full (section 9, Containment). test_i5_data_then_flag_strict, test_i5_data_then_flag_relaxed, test_i5_clear, test_i5_table_full, the reference model's containment rule in test_random_mix and test_random_tables_under_traffic, and the system test test_flag_contained_after_stage2_fault
I6  A read fills an IOTLB entry for a page whose leaf has W set and D clear. A later write hits the entry and is reported as a permission fault, where a walk reports an access fault at stage 1, level 3. A stage-2 permission fault on a hit would also lack its IPA, and a device whose context suppresses records would still get one.                                                       medium   A hit whose permissions fail is handled as a miss. The walk reports the exact fault and its fill replaces the old entry (section 5.1, IOTLB, and section 8.2, Fault records).                                                test_i6_permission_after_warm, test_i6_suppressed_after_warm, test_i6_upgrade_without_invalidation
=== ============================================================================================================================================================================================================================================================================================================================================================================================ ======== ============================================================================================================================================================================================================================ ======================================================================================================================================================================================================================================

7. Review of the SNP Credit and Commit Select Changes
=====================================================

The plan of the changes of rows 29 and 30 was reviewed against the
requirements, the architecture and the interface specification, without the
RTL, by a reviewer who had no part in it. The faults found, and their outcomes, are listed below. The
review also recomputed the answer bound under the new SNP credit rule and
worked through the initial credits, reset in mid-operation, quiesce,
containment, phantom-agent and reclaim snoops and two bridges on one home,
and found no deadlock, because an answer waits only on DAT.O and RSP.S
credits, which the home must always sink, and on the bridge's own commit and
merge progress. Its bound of 11 cycles assumed that a snoop waits only for
its own commit, which row 31 showed to be wrong.

=== ==================================================================================================================================================================================================================================================================== ======== ==================================================================================================================================================================================================================================================================== ========================================================================================================================================================================================================
No. Failing case                                                                                                                                                                                                                                                         Severity Fix                                                                                                                                                                                                                                                                  Covered by
=== ==================================================================================================================================================================================================================================================================== ======== ==================================================================================================================================================================================================================================================================== ========================================================================================================================================================================================================
C1  The home advertises one DAT.O credit and returns it the cycle after each COMMIT. Relaxed 4 KiB bursts surround a strict full-line write H, and whenever it holds a SNP credit the home snoops a granted relaxed line younger than H. Forced commits want about 0.7   high     The head counts the selections it loses to forced commits while it is ready and wins the next one after RX_CREDITS losses, or half of WR_TRACKERS in smaller engines (section 4.3). A forced commit then waits for at most one head turn.                            test_data_head_forced_commits, unit test data_head_turn, assertions a_head_turn_taken and a_head_commit_bounded, head bound proof of make formal
    credits per cycle against about 0.25 returned, so one is pending whenever a credit is free, and H, which carries data, loses every credit for as long as the snoops go on.
C2  The answer bound proof let the home send a snoop whenever the snoop FIFO had room and gave RSP.S a credit in every cycle, so it could not reach the backlog of row 29 and claimed a bound that the RTL missed.                                                       medium   The proof environment returns SNP credits as the RTL does, lets RSP.S and DAT.O lack credits for any stretch, and claims the bound only for snoops that see credits in their first 16 cycles.                                                                        snoop bound proof of make formal
=== ==================================================================================================================================================================================================================================================================== ======== ==================================================================================================================================================================================================================================================================== ========================================================================================================================================================================================================
