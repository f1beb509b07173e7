Design review
=============

The plan was reviewed independently before design work, by working concrete
cases through it. A second set of cases was raised later against the plan and
the requirements, and a third (T) came from reading the scheduler's RTL
against the scheduling chapter. A fourth (U) came from reading the scheduler
and the convergence control, a fifth (V) from an independent review of the
one-budget-per-stored-job mechanism before it was built, a sixth (W) from the
top-level tests on the full-size profiles, and a seventh (X) from working the
split checks, the final flush and the overlapping commit unit through
concrete cases. An eighth (Y) came from an independent review of the
posterior memory of more banks than lanes before it was built, and a ninth (Z)
from an independent review of the ordered-statistics pass, its reservation and
the engines' clock gating before they were built. Each finding that held is listed with the failing case, its
severity, the change made and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - A measurement error in round 3 of window 0 to 7 (W = 8, C = 4) flips detectors of rounds 3 to 9. Fold-back limited to the overlap rounds left the flips in rounds 8 and 9, and the next window committed a spurious correction.
     - high
     - The committed decisions of the six rounds before a window travel with the job, and every check folds its edges to them into its syndrome bit in every pass.
     - ``window_mgr`` test ``r1_history_fold_data``, ``engine`` test ``r1_history_fold``
   * - R2
     - With W = 2, C = 1, a slow job let two more rounds arrive, leaving three rounds for a final job with two slots.
     - high
     - Normal windows are issued while more than W uncommitted rounds remain, and only the last job, of at most W rounds, commits everything.
     - ``window_mgr`` test ``r2_final_flush``, top-level test ``final_flush``
   * - R3
     - A result of a faulted patch landed after a flush re-armed it, and a flush in mid-packet left an engine waiting for flits.
     - high
     - Per-patch epoch in job and result, stale results discarded, a faulted patch's job revoked, and a flush waits for the end of the patch's job packet.
     - ``window_mgr`` test ``r3_flush_epoch``, ``commit`` unit test (stale epochs), ``fair_sched`` unit test (halted patch) and top-level test ``fault_revocation`` (one engine)
   * - R4
     - With eight aligned patches, the one engine that was eligible took four jobs while three engines went idle, and the last commit came about 4,500 cycles after its round.
     - high
     - An engine is eligible only when no job is pending for it, and a job that finds no eligible engine waits in the scheduler.
     - ``fair_sched`` unit test (every grant of its schedulers checked against the eligible engine with the lowest occupancy and the lowest index on a tie, from reservations, pending flags and occupancy counts that the testbench keeps from its own stimulus, and a case in which an empty engine wins over a fuller one of lower index)
   * - R5
     - Deadlines counted from a stamp taken up to 265 cycles after arrival, and admission left out the result wait and the commit, so a record was 29 cycles late.
     - high
     - Rounds are stamped at the ingress, and admission counts the iteration, the leg switch, the unload, the result wait and the commit as one constant.
     - ``syn_ingress`` test ``r5_ingress_stamp``, ``fair_sched`` unit test and proof ``sched_safety`` (extras fit the deadline)
   * - R6
     - A noisy patch's extras made another patch's output differ, and an unpredicted final job waited for a whole pass.
     - high
     - Jobs enter the scheduler at a time fixed by their stamps and the timetable, admission counts predicted jobs, an unpredicted job revokes reserved extras and the revoked job ends at its last completed iteration, never inside its guaranteed iterations, and the final pass is gone.
     - top-level tests ``noisy_patch_isolation``, ``noisy_swap_isolation``, ``profile_swap_isolation``, ``prediction_refuses_extra`` (one engine) and ``revocation_final_jobs``
   * - R7
     - Occupancy updates chained a four-way minimum and an add in one cycle, and the count was decremented from the far end of a long channel.
     - high
     - One assignment per cycle from registered counts, and drain events return through a pipe as deep as the channel.
     - ``eb_nets`` tests ``test_r7_occupancy`` and ``test_r7_channel_full``, top-level assertion ``occupancy_matches_flits_a``
   * - R8
     - With bank ``(m + 16 s) mod 128`` a round slice needed nine beats, past the message memory and the budget.
     - high
     - Linear index ``g = 288 s + m``, bank ``g mod 128``, entry ``g div 128``.
     - ``engine`` test ``r8_bank_map``, ``sched_store`` bank-collision checks
   * - R9
     - Restart-leg switches appeared in no cycle count.
     - medium
     - A switch costs at most 32 cycles and is counted by the budget and the admission test. The guaranteed iterations contain no switch.
     - ``engine`` restart-leg tests and the model's ``legs`` vectors (``make test-engine-vectors``)
   * - R10
     - A swap formed detectors from new definitions over old outcomes, so about half of them fired without noise. Reading rounds before the start as zero had the same flaw.
     - high
     - Each term carries boundary rules, and edges to mechanisms before the boundary are masked.
     - ``det_former`` test ``r10_start_boundary``
   * - R11
     - The claimed engine load of three busy engines did not hold at the first plan's cycles per job.
     - low
     - Budget recomputed, 770 to 856 cycles a job.
     - scheduling chapter, budget table
   * - S1
     - Patch A converging early let a waiting job start sooner, so patch B was granted an extra iteration in one run and refused in the other, and the waiting job's latency changed by half.
     - high
     - Dispatch and extras follow a timetable that charges each job its worst-case guaranteed time and its reserved extras, whatever it uses, and a patch's next job enters at the later of its last round's stamp plus the forming allowance and its previous job's timetable end, so no decision depends on when another patch's job converged or committed.
     - top-level tests ``early_finish_isolation`` and ``noisy_patch_isolation``, ``fair_sched`` unit test (two schedulers with different engine speeds give identical grants)
   * - S2
     - A swap to the same code with new priors dropped or disabled a detector that compares a plaquette across the swap, so errors went unseen or the detector fired at random.
     - high
     - Terms and edges carry a separate swap rule that can keep pre-swap outcomes and mechanisms. The start rule applies only at the experiment start.
     - ``det_former`` swap tests
   * - S3
     - A new experiment starting before the old one's final commit was mixed into the final job or dropped.
     - high
     - A start round is accepted after an end round, the final job stops at the end round, and the next experiment's windows wait for the final record.
     - ``syn_ingress`` start-after-end test, ``window_mgr`` test ``new_experiment_before_final_commit``
   * - S4
     - A flush overtook a result that had passed its epoch check, which then freed slots of the new experiment.
     - high
     - A flush also waits until the commit unit holds no checked result of the patch, including the transfer to the window manager.
     - ``commit`` unit test (``holding_o``) and its proof ``commit_order``, top-level ``ingress_events`` (fault, flush and restart)
   * - S5
     - All patches ending one round after an aligned window needed two regular and two final jobs per engine, and the last commit came about 235 cycles late.
     - high
     - No restart leg inside the guaranteed iterations, job loading overlapped with unloading, and the final jobs counted in the budget.
     - top-level test ``aligned_final_flush``, budget in the scheduling chapter
   * - S6
     - A final job of eight rounds needs 18 decision rows and 19 result flits, but the plan allowed 9 and 10, and the wind-down assumed 10-flit packets.
     - high
     - Unload, result packet and buffers sized for eight rounds, and the wind-down recomputed for 19-flit packets.
     - ``commit`` unit test (eight-round results), ``engine`` tests with final jobs of eight rounds
   * - T1
     - A prediction that passed during the scheduler's seven stages still limited the extras of the job placed, which got none where the chapter gives ten.
     - medium
     - A prediction counts as live only if it still lies ahead in the placement cycle.
     - ``fair_sched`` unit test (passing prediction, and every placement near a prediction checked exactly)
   * - T2
     - A write to ``ITER`` one cycle before a placement sent the engine five guaranteed iterations while its reservation was charged for four.
     - medium
     - The guaranteed and maximum counts are taken once for the chosen job and carried with it to the grant.
     - ``fair_sched`` unit test (``ITER`` written at ten offsets around a placement)
   * - T3
     - A job whose entry lay more than 32,767 cycles back, behind engines held by a stalled frame port, dropped out of the waiting set for another 32,768 cycles.
     - medium
     - A passed entry is kept until the job is placed.
     - ``fair_sched`` unit test (four engines held for 40,000 cycles)
   * - T4
     - The scheduler's unit test had lost its long idle phase and its reset under traffic, which the proofs chapter relied on.
     - low
     - Both phases restored and checked at the ports.
     - ``fair_sched`` unit test
   * - U1
     - Under a held result path, job B sat stored behind job A's result past B's reservation end, the scheduler started job C on the same engine, and C's start replaced B's pending budget and cleared its pending revocation, so B ran with C's budget.
     - high
     - An engine keeps one budget per stored job with the tag of its start and reports ``stored``. No start goes to an engine that reports a stored job or has one pending, and every revoke or grant carries the tag of the engine's latest start.
     - ``engine`` test ``stored_budget``, ``fair_sched`` unit test (a job held stored for 3,000 cycles), top-level test ``held_results`` (seeds 1 to 3)
   * - U2
     - Deadlines were ordered by the sign of a 16-bit difference, so a job that had waited more than 32,767 cycles sorted behind fresh jobs.
     - medium
     - Each request has a sticky overdue flag. Overdue jobs go ahead of every job that is not, and keep their order among themselves.
     - ``fair_sched`` unit test (engines held for 40,000 cycles, overdue order)
   * - U3
     - A halted patch's revocation waited for a cycle with no placement, fired on a flush that the interface chapter did not mention, and its prediction stayed live, so a faulted patch still limited other patches' extras.
     - medium
     - A halted revocation goes ahead of any placement and reaches the engine 2 to 10 cycles after the halt, a flush counts as a halt, and the prediction is dropped when the patch halts. Both chapters state the cycles.
     - ``fair_sched`` unit test (halt revocation, prediction drop), top-level tests ``fault_revocation`` and ``flush_revocation`` (one engine)
   * - U4
     - The scheduler's bound checker charged a job with ``ITER`` of its start cycle, while the scheduler charges the setting of six cycles before the placement, so a write near a placement could fire ``extra_headroom_p`` falsely.
     - low
     - The checker charges each job with ``ITER`` as it was six cycles before its placement and checks the sideband's counts against it.
     - ``fair_sched`` unit test (``ITER`` written around a placement with extras)
   * - U5
     - Fault cause 4 (``SOFTWARE``) was defined and never raised.
     - low
     - The cause was taken out of the interface, the package and the register header.
     - interface chapter, record cover point
   * - V1
     - Patch P faulted two cycles before its stored job B began decoding. The halted revoke for B reached the engine in the cycle that B's stored budget was copied to the decoding set, and was lost, so B ran all its extras while the scheduler had already cut its reservation.
     - high
     - The copy to the decoding set takes a pulse that arrives in the same cycle for the stored job's tag.
     - ``engine`` test ``stored_budget`` (revokes around the start cycle)
   * - V2
     - After a long frame-port hold ended, the one packet sender could stall behind an engine still decoding its stored job, so other engines' packets started up to one job's decode late.
     - medium
     - The scheduler places a job only on an engine that is idle or unloading, so no packet goes to an engine that still decodes, and the sender has one packet stream per engine (see V4), so a stream that waits holds only its own engine's packet. Under the timetable an engine has always ended decoding when it opens, so no decision changes. Deadlines and isolation are still promised only while the frame port takes every record when offered, the top-level assertion on job ends holds off after a hold for the time derived in the Scheduling chapter (Isolation), and the load checker checks every packet.
     - ``fair_sched`` unit test (held engine case: engines decoding past their reservations take no job for 300 cycles, and the released one takes the waiting job within two cycles of starting to unload), ``window_mgr`` unit test (``v2_held_engine``: one engine refuses its packet for 3,200 cycles while the other three packets leave on time), top-level test ``held_results``
   * - V3
     - While an engine reported ``stored`` past its reservation end, stage 1 still counted it as ending soon and as covering predictions, so rule 4 could grant extras it would otherwise refuse during a hold.
     - medium
     - An engine whose job is pending or stored past its reservation is held. It does not end soon in the revocation test and covers no prediction.
     - ``fair_sched`` unit test (held engine case: with one engine stored past its reservation, an urgent unpredicted job revokes another engine and meets its deadline). Top-level test ``held_results`` runs such holds but compares each record at the count it reports, so it cannot show an extra granted wrongly
   * - V4
     - In an aligned wave the one packet sender sends four packets back to back, so the fourth job's first flit reached its engine 74 cycles after its grant, against the 35 cycles of ``LOAD``.
     - medium
     - Each engine has its own packet stream, and one reader fills the streams' buffers from the detector and history memories, one job every 8 cycles. Every job placed by the scheduler has its first flit at its engine 8 cycles after its grant and its last flit 35 cycles after it (W = 8, shipped build). The top-level checker ``fbp_load_check`` asserts ``CHARGE_LOAD - MAX_JOB_FLITS + 1`` and ``CHARGE_LOAD`` in every run. The scheduler places jobs at least nine cycles apart, more than the reader's 8 cycles (``GRANT_SPACING``), so its charge no longer carries a queue term and an aligned wave's packets are charged ``LOAD`` alone. The scheduler, its bound checker and ``sched_safety`` check the spacing.
     - ``window_mgr`` unit test (``aligned_wave``), top-level tests ``worst_case_aligned``, ``aligned_final_flush`` and ``four_engines_full_load`` (``fbp_load_check``), ``fair_sched`` unit test (spacing of every placement), ``sched_safety`` (``grant_spacing_p``)
   * - V5
     - The mechanism's text cleared the pending flag on a state it could not observe, named ``grant_extra`` in the tag rule although the scheduler never drives it, and left the walker's ``guaranteed`` input unnamed.
     - low
     - The pending flag clears on ``stored``, or on leaving idle when the engine was idle at the placement. ``guaranteed_o`` stays on the stored job's budget.
     - scheduling and engine chapters
   * - W1
     - On the full-size profile every job takes its whole charge. When jobs on several engines end together, the commit unit takes one result at a time, so the records of a wave leave 30 to 49 cycles apart and the last job of a wave commits after its job end (``E_p``), which the isolation argument relies on.
     - medium
     - The commit unit takes one result flit in every cycle and projects each decision flit as it arrives, so the records of a wave leave one packet length apart (see X4).
     - ``commit`` unit test (waves of eight results), top-level tests ``full_worst_case_aligned``, ``full_noisy_patch_isolation``, ``full_color_mix``
   * - W2
     - All eight patches end one round after an aligned window on the full-size profile: two regular and two final jobs an engine take about 2,850 cycles from the wave under the charges, so four final records come up to 2,563 cycles after their last round.
     - medium
     - Final jobs are predicted from their end rounds (X2), the load of a job overlaps the unload of the one before, the packets of a wave go to their engines side by side (V4) and the commit unit takes a result flit every cycle (W1). At 7 beats a slice the scheduling chapter's own worst-case sum ends the last final record by 2,808 cycles after the aligned round, within the final jobs' 3,000 (Aligned final flush).
     - top-level tests ``full_aligned_final_flush`` and ``full_aligned_final_flush_capped``
   * - W3
     - Four final jobs of the full-size profile revoke the reserved extras of all four engines with deadlines within 30 cycles, but the revocations go out one at a time with the settling time between them, about 62 cycles apart, so two records are late (2,424 and 2,476 cycles).
     - medium
     - One decision revokes as many of the latest candidates as there are urgent waiting jobs beyond the engines that end soon, counting jobs that fall urgent within 32 cycles, and a revoked engine opens 19 cycles after the decision.
     - ``fair_sched`` unit test (joint revocation case: four final jobs with deadlines 10 cycles apart revoke four engines in one decision and all meet their deadlines), top-level test ``full_revocation_final_jobs``
   * - X1
     - A phase within every count limit whose mechanisms each have two edges into their own round's slice and one into the next puts 8 edges on each of 32 banks of every slice. A beat takes one edge per bank, so the slice needs 8 beats whatever its lane count, and counting lanes alone missed it.
     - high
     - A slice's beats are the larger of its lane bound, ``ceil(edges / 128)``, and its busiest bank's edge count. The store counts both bounds, one edge per bank in a beat (code 1) and at most 7 beats (code 3). The compiler packs checks, split where needed, into the fewest beats both bounds allow. With 160 banks behind the 128 lanes (Y1 to Y3) the shipped 12x18 honeycomb packs in 7 beats.
     - ``sched_store`` unit test (``split_checks`` and ``limits``), the model's compiler tests (``dv/model/test_compiler.py``, ``make test-model``)
   * - X2
     - At cycle 1,067 of the aligned final flush the last second-wave job was placed with 8 extras, because final jobs were never predicted and no waiting final job's spare time fell low enough to revoke them. The last final job was placed at 2,785 and its record came at about 3,361, past 3,000.
     - high
     - When a patch's end-of-experiment round leaves the ingress, its next job is predicted at the later of the round's stamp plus ``FORM`` and ``E_p`` (or at the regular prediction when that is earlier), and every later regular placement of the patch keeps predicting it until the final job is placed.
     - ``fair_sched`` unit test (aligned final flush case: no second-wave job gets extras where rule 2 alone would allow them, and every final record fits 3,000 cycles after the aligned round). The case runs 12 guaranteed iterations at 7 beats a slice. Top-level tests ``aligned_final_flush`` and ``aligned_final_flush_capped``
   * - X3
     - A split check whose first part passed on only its message-sign parity read as satisfied when one edge had ``P = +2`` and ``C_old = +5`` (``V`` negative, hard decision 0). With every other check satisfied, the iteration was declared converged although that check's syndrome was not reproduced.
     - medium
     - The first part carries the hard-decision parity of the posteriors it read and the check's enable. The syndrome bit is counted once, and the closing beat sets the unsatisfied flag.
     - engine vector set ``split_x3`` at message widths 5 to 8 (``make test-engine-vectors``), the model's X3 unit test (``test_split_check_uses_hard_decisions_not_signs``), and the ``engine`` test ``split_checks``, whose own decoder judges convergence on the posteriors' hard decisions over random split checks
   * - X4
     - A commit unit that overlaps results must keep a flush of a patch waiting while any result of the patch is inside it. A flush one cycle after a result's header, or while its record waits at a held frame port, would otherwise free the patch's slots before the transfer and record of a result that passed its checks.
     - medium
     - ``holding_o`` covers every kept result from the cycle after its header until its record is taken, in the header stage, the decision stage and the record register. A header is taken only while the record register is empty, and the last flit's transfer and the record are loaded in the same cycle.
     - ``commit`` unit test (flush one cycle after a header with the frame port free and held, then a result of the old epoch discarded and one of the new epoch recorded), proofs ``commit_order`` and ``commit_once_prove``
   * - Y1
     - With 144 banks and a slot stride of 329, a lane of slot 5 with lookback 2 and mechanism 250 needs the per-slot constants 123 and 6, a compare and subtract to 106, an add to 229, a compare and subtract to bank 85 and an add to entry 8. Four dependent carry steps replaced one 12-bit add on the stage that forms a lane's bank and entry, already the engine's latest path.
     - medium
     - B = 160 banks, stride 289. The walker forms each lane's key ``(m - 289 back) mod 160`` and quotient on the table write path and stores them in the beat tables, so the lane stage only selects them. At ``R - 1`` bank ``b`` matches the lane whose key equals a per-slot constant and adds a per-bank, per-slot constant to its quotient. No stage was added and D stays 17.
     - ``engine`` unit test (the walker's ``lane_layout_a`` and the testbench's bank map, recomputed from ``g = 289 t + m`` on every lane), ``make synth-unit SYNTH_TOP=fbp_engine`` (+9 ps), ``make synth SYNTH_TOP=fbp_engine SYNTH_KEEP="fbp_bp_engine fbp_graph_walker"`` (+46 ps)
   * - Y2
     - The first packing evidence spread the 32 free lanes over all seven beats, but the engine requires a continued beat to be full, so no beat could be continued and seven beats of whole checks hold at most 70 of the 72 checks. Under the engine's rule a full beat leaves 16 of 144 banks free, not 20, and that layout had not been annealed.
     - medium
     - The compiler anneals under the engine's rule, with beats of 120, 120, 120, 120, 128, 128 and 128 lanes, the last three joined by split checks. At 160 banks it packs the 12x18 honeycomb in 7 beats with no collision in its ordinary run (49,870 steps).
     - the model's compiler tests (``test_full_image_fills_seven_beats``, ``make test-model``), ``python3 dv/tb/gen_top.py --full-profile``
   * - Y3
     - The engine's occupancy test and the ``split_full`` vector set ran on the stored 8-beat image, and every vector set was compiled for ``g mod 128``. Under the new rule the store would refuse them or a delta would be lost in a shared bank.
     - low
     - The stored image and every vector set are compiled for 160 banks. The 8-beat image, remade by the compiler's bank-count option, is kept only as a case the store refuses.
     - ``sched_store`` unit test (the 7-beat image accepted, the 8-beat image refused with code 3), ``make test-engine-vectors`` (88 of 88 bit-exact), ``engine`` test ``occupancy`` on the stored image
   * - Z1
     - Admission described against the engines that are idle now refused the pass on every job at full load with one job entering every 300 cycles, and let one patch's early convergence decide whether another patch's window got the pass.
     - high
     - Every admission, prediction and revocation decision reads only reservation ends, stamps, registers and credits. The pass is reserved at placement under the same four rules as extras, with ``charge(W, x, o)`` and the pass's credit, and is revoked through the extras' path.
     - ``fair_sched`` unit test (passes reserved, refused and revoked against the testbench's own rules, and placements one cycle inside and outside rules 2 and 4), the model's ``test_full_load_gets_the_pass`` and ``test_aligned_wave_refuses_the_pass`` (``make test-model``), ``sched_safety`` with the pass in its model. The engine does not run the pass yet, so no top-level test shows a pass taken.
   * - Z2
     - Writing the pass's decision over the BP decision bits row by row let a revoke in mid-write return a record that was neither decision.
     - medium
     - The pass writes its decision apart from the BP decision bits, and the unload's source is to switch with one flag once the write is complete. The ordered-statistics chapter states the outcome of a revoke and the switch in one cycle.
     - ``osd`` unit test (a revoke in every cycle of one pass, the ``done_o`` cycle included, with no write after the revoke). The switch of the unload's source sits in the engine, where the pass is not yet built, so it has no test.
   * - Z3
     - Restart legs shorter than 12 iterations would put leg switches inside the guaranteed iterations, which the charge does not hold.
     - medium
     - No change to the design: the guaranteed iterations never contain a leg switch, and the extras' switches are charged in ``X(W, x)``.
     - ``engine`` restart-leg tests and the model's ``legs`` vectors (``make test-engine-vectors``), as for S5
   * - Z4
     - At 5-bit messages the posterior register has 7 bits, so a rank held in it cannot also mark a mechanism outside the first 128 candidates.
     - low
     - A candidate flag is kept beside the rank in each bank entry.
     - ``osd`` unit test (rank writes checked with their keep flags, windows of 127, 128 and 129 candidates). The test runs at the default message width only.

Arrival prediction of first jobs and late rounds
------------------------------------------------

The amended arrival prediction (first jobs predicted from their start round,
passed predictions kept and taken as lying at the placement cycle) was
reviewed before it was built, by playing the scheduling chapter's rules cycle
by cycle in a timetable script. The script gives the placements, revocations
and the final record of the aligned final flush exactly as the chapter does,
and the report's input under the current rule as the report gives them. Under
the amended rule the report's input and its aligned and 75-cycle variants at
weights of 63 give no late job, and neither do windows aligned, 75 and 300
cycles apart and at random offsets with experiments ending one round after a
window, random weights and rounds that arrive up to 589 cycles late with the
rounds after them shifted as well. The bound of 2,046 cycles and the 2,672
cycles of the first job's entry hold as written, and the argument also covers
reservations made after the start round until its prediction is live. Patches
of W 2 to 4 beside patches of W 8 gave no late job, although the argument of
the first job after reset does not cover them. A start round in ``ENDING``,
credits at the cap and one engine behave as the amendment states. The findings
below held.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - AA1
     - Shipped build, W 8, C 4, ``P_WEIGHT`` 63, ``ITER`` and ``P_PERIOD`` at reset. Patch 0 sends rounds 0 to 8 at ``T + 600 r`` (``end`` on 8), patches 1 to 7 the same from ``T + 1,780``, and ``s`` is patch 0's round 7. At ``s + 279`` patch 0's first job takes engine 0 with 16 extras, limited by rule 4 to the first jobs predicted at ``s + 2,052``, so ``R_0 = s + 2,032`` and ``E_0 = s + 2,099``. The end round at ``s + 600`` predicts the final job at ``E_0``, but the patch's own prediction sets no limit to its own job. Patches 1 to 4 enter at ``s + 2,052`` and take engines 0 to 3 at ``s + 2,059`` to ``2,086`` without extras. The final job (deadline ``s + 3,000``) enters at ``s + 2,099``, has nothing to revoke and is placed at ``s + 2,785``, and its job end is 361 cycles past the deadline. The current rule fails the same way. Started at other offsets from 0 to 2,995 cycles in steps of 5, patches 1 to 7 give such a late final job at 70 offsets, by up to 601 cycles.
     - high
     - The proposed rule was not taken, because it would cost extras on every placement. The end round of a patch revokes its own job's reserved extras and pass when they put its job end after ``s_end + FORM``, and a regular job placed after its end round must end by ``s_end + FORM - WIND_DOWN - M`` (Scheduling chapter, Halted patches and Extra iterations). In this case the cut follows the end round at ``s + 600`` and the final job enters long before the other patches' first jobs.
     - ``own_extras_before_end``, ``own_extras_after_end`` and ``own_extras_end_unseen`` (``make test-top``), the scheduler's unit test (``make test-fair_sched``), ``test_final_job_after_its_own_extras``, ``test_continuous_load_meets_every_deadline`` and ``test_continuous_load_after_a_long_wait`` (``make test-model``)
   * - AA2
     - Windows 300 cycles apart at full load, W 8, C 4, weights of 63. A job enters at its patch's prediction ``pi`` and is placed at ``pi + 7``, so under the amended rule its own prediction is passed and ranks first. The predictions at ``t + 293``, ``t + 593`` and ``t + 893`` move to ranks 2 to 4, and the last is uncovered. Every job gets one extra instead of five, and a patch with ``P_OSD.enable`` set is refused the pass on every job (``1,149 + 8 > 893``), against the chapter's figure of the pass on every job at that load.
     - medium
     - The prediction of the job being placed, and that of a patch whose job has entered, take no rank in rule 4 (Scheduling chapter, Arrival prediction). The prediction itself stays until the placement, so a job that has not entered still holds its engine.
     - ``test_placed_job_takes_no_rank`` (``make test-model``), ``first_job_extras_staggered`` (``make test-top``)
   * - AA3
     - Stamps are 16 bits and compared by the sign of their difference. A patch stops sending in mid-experiment with its prediction ``pi`` passed. From ``pi + 32,768`` the prediction reads as lying 32,768 cycles ahead, ranks last and no longer refuses other patches' extras, and if the round comes then its job meets extras reserved over it, which item 2 of the amendment excludes.
     - medium
     - Built as proposed: a passed prediction is marked, and the mark stays until the prediction is dropped.
     - the scheduler's unit test, its long pinned-prediction phase (``make test-fair_sched``)
   * - AA4
     - The report's input with ``P_PERIOD`` 0 (the register's value for an unknown period) or 1,000 on every patch gives no first-job prediction in time. The script then gives the current rule's placements exactly, with revocations at ``s + 1,802`` to ``2,027``, patch 0's final job placed at ``s + 2,547`` and job ends of final jobs up to 297 cycles past their deadlines.
     - medium
     - The interface chapter's Deadline paragraph states that every patch's ``P_PERIOD`` is set to its round period. A patch with ``P_PERIOD`` 0 is unpredicted by design, which the revocation tests use.
     - no test: a condition of the promise. ``revocation_final_jobs`` and ``fault_revocation`` (``make test-top``) run patches with ``P_PERIOD`` 0 on purpose
   * - AA5
     - A pinned prediction of rank 1 lies at the placement cycle ``t``. Engine 0 is unloading with ``R_0 = t + 20`` and is assigned as the lowest eligible index, and engine 1 is idle. By the definition one engine other than engine 0 ends by ``t``, so the prediction is covered and extras may be reserved. By the shortcut ``k >= n(pi)`` with ``n(t) = 1`` it is uncovered and no extras are reserved. The shortcut rests on every eligible engine having ``R_e <= pi``, which fails for every ``pi`` within ``LOAD_OVERLAP`` of ``t``, so for every pinned prediction.
     - low
     - Not changed. The shortcut refuses extras one engine early for a prediction within ``LOAD_OVERLAP`` of ``t`` and never admits them late, so the deadline is kept, and the case is listed in the known issues.
     - no test

Built arrival prediction
------------------------

The built scheduler's arrival prediction was read against the Scheduling
chapter, line by line in the timetable, choice and order modules, the chapter,
the model's timetable and its tests, and in parts of the unit testbench, with
scratch testbenches of the scheduler alone for the first three findings. The
top module, the interface chapter, the proofs and the other top-level tests
were read as a change only.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - AB1
     - W 8, C 4. A regular job of patch 0 with its own prediction passed is placed at 1,279, and its end round (stamp 1,274) leaves the ingress in the same cycle. The final job is predicted at 3,672, the regular prediction, where the chapter gives ``max(min(r_p, s_end + FORM), E_p) = 2,107``. A cycle earlier or later the prediction is 2,107.
     - medium
     - The placement in the cycle of the end round compares the end round with the placement's own new prediction (Scheduling chapter, Arrival prediction).
     - the scheduler's unit test, end round a cycle before, in and a cycle after the placement (``make test-fair_sched``)
   * - AB2
     - A patch ends an experiment and, before its final job is placed, sends a start round and an end round, or one round with both flags. The final placement clears the ending state, so the new final job is predicted from the held start round only (6,072 against an entry at 2,883), or not at all.
     - medium
     - An end round of an experiment begun while ending is held and keeps the patch ending after the final placement, which predicts from it (Scheduling chapter, Ending patches). The old final job's extras are then cut under the level condition.
     - the scheduler's unit test, both forms; ``ending_experiment_single`` and ``ending_experiment_pair`` (``make test-top``), which also pass without the fix (known issues); ``test_start_round_while_ending`` (``make test-model``)
   * - AB3
     - The model's timetable dropped an end round's revocation flag at the first settled cycle that found nothing to revoke, so a regular job placed 1 to 8 cycles after the round kept 30 extras, and the final record came 1,605 cycles after its last round instead of 1,075. The model also applied the end round's limit 9 cycles after the round left the ingress, the scheduler 6.
     - low
     - The model keeps the flag as a level until the final placement or a halt, and applies the limit from 6 cycles, as the chapter now states.
     - ``test_end_round_limits_from_six_cycles_after_the_ingress`` (``make test-model``), the unit test's edge phase, ``own_extras_end_unseen`` (``make test-top``)
   * - AB4
     - The unit test's reference replaced a passed prediction at an end round, and its random traffic checks rule 4 at no placement within 14 cycles of a start or end round. Seeds 4, 15, 26 and 31 failed on faults of the testbench.
     - low
     - The reference keeps a passed prediction, the four faults were mended and seeds 1 to 33 pass. The random traffic's gap stays, listed in the known issues.
     - ``make test-fair_sched``, seeds 1 to 33
   * - AB5
     - ``own_extras_end_unseen`` accepted grants 7 to 13 cycles after the end round's stamp without checking the revocation that the level condition gives, and some of them already fell under the limit.
     - low
     - The test places the grant 0 to 7 cycles after the round leaves the ingress and checks one revoke pulse 10 cycles after the grant up to 5 cycles, and none from 6.
     - ``own_extras_end_unseen`` (``make test-top``)
