==================
twig-seq test plan
==================

What the verification of twig_seq measures, and where. ``make coverage`` runs every unit and
top-level test again on coverage builds and merges their databases; it fails if the RTL's line
or branch coverage is under 90 % or if a cover point below was never hit. The cover points are
cover properties in ``tb/chk/twig_seq_cover.sv``, bound into the top level as
``u_twig_seq_cover``; only that instance's counts are read. The test named is one that hits
the point, read from its own coverage database of a ``make coverage`` run; most points are hit
by several tests.

Only the RTL under ``rtl/`` is measured: ``tb/coverage.vlt`` turns coverage off for the
benches, models and checkers, and holds no other exclusion. The points that the suite does not
reach are left in the figure, not excluded: the ``default`` arm of cmd_rx's opcode decode (all
sixteen opcodes have an arm) and of the validator's state register (two bits, three states),
and the validator's reduction of more than four branches to four groups, which the default
parameters (four branches) do not elaborate into logic that runs: it is exercised at the wide
set, where coverage is not measured.

Verdicts and SUMMARY
====================

=============================  ===========================  ==================================
feature                        cover point                  test that hits it
=============================  ===========================  ==================================
verdict OK                     ``c_verdict_ok``             top/t11_sync
verdict NO_MATCH               ``c_verdict_no_match``       top/random_trees_1
verdict ILLEGAL_Y              ``c_verdict_illegal_y``      top/random_trees_2
verdict TIMEOUT                ``c_verdict_timeout``        top/timeout_edges
verdict BUDGET                 ``c_verdict_budget``         top/errors
LIN_MISMATCH, real fault       ``c_verdict_lin_mismatch``   top/lin_example
LIN_MISMATCH, self-test        ``c_verdict_lin_injected``   top/lin_selftest
BANK_ERROR                     ``c_verdict_bank_error``     top/storage_walker
SUMMARY of a quiet RUN         ``c_summary``                top/latency_sweep
path weight equal to budget    ``c_budget_equal``           top/customer_example_hand
=============================  ===========================  ==================================

Errors
======

=============================  ===========================  ==================================
feature                        cover point                  test that hits it
=============================  ===========================  ==================================
UNKNOWN_OP                     ``c_error_unknown_op``       top/errors
RANGE                          ``c_error_range``            top/errors
ACTIVE_BANK                    ``c_error_active_bank``      top/errors
NOT_VALIDATED                  ``c_error_not_validated``    top/errors
BUSY                           ``c_error_busy``             top/run_repeat
NO_TREE                        ``c_error_no_tree``          top/errors
NOT_ARMED                      ``c_error_not_armed``        top/lin_selftest
=============================  ===========================  ==================================

VALIDATE and READ
=================

=============================  ===========================  ==================================
feature                        cover point                  test that hits it
=============================  ===========================  ==================================
pass                           ``c_validate_pass``          top/t11_sync
re-check of the active bank    ``c_validate_recheck``       top/storage_walker
fail BAD_SYMBOL                ``c_vfail_bad_symbol``       top/validate_hand
fail BAD_CHILD                 ``c_vfail_bad_child``        top/validate_hand
fail NO_ROOT                   ``c_vfail_no_root``          top/errors
fail OVER_BUDGET               ``c_vfail_over_budget``      top/budget_edges
fail PARITY                    ``c_vfail_parity``           top/storage_validate
fail TABLE_PARITY              ``c_vfail_table_parity``     top/storage_walker
READ NODE                      ``c_read_node``              top/readback
READ BRANCH                    ``c_read_branch``            top/readback
READ WEIGHT                    ``c_read_weight``            top/readback
READ YALPHA                    ``c_read_yalpha``            top/readback
READ BUDGET or LIN_K           ``c_read_scalar``            top/errors
READ ROW_STAGED                ``c_read_row_staged``        top/readback
READ ROW_ACTIVE                ``c_read_row_active``        top/readback
=============================  ===========================  ==================================

Swap, timeout, back-pressure and the commit wait
================================================

==========================================  ===========================  ==============================
feature                                     cover point                  test that hits it
==========================================  ===========================  ==============================
SWAP taken while a RUN is in progress       ``c_swap_while_running``     top/swap_during_run
SWAP in the cycle the last response is      ``c_swap_last_response``     top/swap_last_response_hand
accepted
response accepted at exactly TIMEOUT_CYC    ``c_response_at_timeout``    top/timeout_edges
``fail`` cleared by CLEAR_FAIL              ``c_fail_cleared``           top/storage_walker
res stalled with all three sources pending  ``c_res_all_pending``        top/rr_order_hand
SET_LIN waiting for a held report           ``c_commit_waits``           top/lin_selftest
==========================================  ===========================  ==============================

lin_chk order changes
=====================

Every order reached from a smaller and from a larger one, as far as 0..K_MAX (4) allows.

=============================  ===========================  ==================================
feature                        cover point                  test that hits it
=============================  ===========================  ==================================
k = 0 from above               ``c_lin_k0_down``            top/lin_setlin
k = 1 from below, from above   ``c_lin_k1_up``,             top/lin_setlin,
                               ``c_lin_k1_down``            top/lin_setlin
k = 2 from below, from above   ``c_lin_k2_up``,             top/lin_example,
                               ``c_lin_k2_down``            top/lin_setlin
k = 3 from below, from above   ``c_lin_k3_up``,             top/lin_random_1,
                               ``c_lin_k3_down``            top/lin_setlin
k = 4 from below               ``c_lin_k4_up``              top/lin_random_1
=============================  ===========================  ==================================

Reset in operation
==================

=============================  ===========================  ==================================
walker state at reset          cover point                  test that hits it
=============================  ===========================  ==================================
idle between repeats of a RUN  ``c_reset_idle``             top/reset_midrun
waiting for x_ready            ``c_reset_wait_x``           top/random_trees_2
waiting for the response       ``c_reset_wait_y``           top/t11_diag
holding a verdict              ``c_reset_verdict``          top/t11_homing
holding a SUMMARY              ``c_reset_summary``          top/latency_sweep
=============================  ===========================  ==================================

Release 2.0: interrupt, failure trace, periodic check, walker parity
====================================================================

The tests named in this section are the top-level tests written to hit each point (their cases
come from ``model/gen_cases_v2.py``, or from ``tests/cases/`` for ``_hand``); a ``make coverage``
run on the 2.0 RTL has not yet confirmed them. The top bench also checks ``irq`` in every cycle
against its own model of irq_ctl (``tb/top/tb_irq_check_pkg.sv``), the start strobe of every
period's RUN (from its first x, a verdict without x, or the SUMMARY of a start that begins no
experiment) against the model's period schedule (``model/periodic.py``), and the cycle busy falls
at the end of a check by the specification's registered rule. ``top/state2_after_check`` reads
STATE2 after reset, during a check and after it has ended.

==========================================  =================================  ==============================
feature                                     cover point                        test that hits it
==========================================  =================================  ==============================
irq VERDICT set, cleared                    ``c_irq_set_verdict``,             top/irq_sources
                                            ``c_irq_cleared_verdict``
irq BANK_ERROR set, cleared                 ``c_irq_set_bank_error``,          top/irq_sources
                                            ``c_irq_cleared_bank_error``
irq LIN_ALARM set, cleared                  ``c_irq_set_lin_alarm``,           top/irq_sources
                                            ``c_irq_cleared_lin_alarm``
irq PERIOD_FAIL set, cleared                ``c_irq_set_period_fail``,         top/irq_sources
                                            ``c_irq_cleared_period_fail``
irq OVERRUN set, cleared                    ``c_irq_set_overrun``,             top/irq_sources
                                            ``c_irq_cleared_overrun``
irq TRACE set, cleared                      ``c_irq_set_trace``,               top/irq_sources
                                            ``c_irq_cleared_trace``
irq ERROR set, cleared                      ``c_irq_set_error``,               top/irq_sources
                                            ``c_irq_cleared_error``
irq VALIDATE_DONE set, cleared              ``c_irq_set_validate_done``,       top/irq_sources
                                            ``c_irq_cleared_validate_done``
irq RUN_DONE set, cleared                   ``c_irq_set_run_done``,            top/irq_sources
                                            ``c_irq_cleared_run_done``
IRQ_CLEAR at the edge of a new event        ``c_irq_clear_with_event``         top/irq_sources
trace kept in FIRST_FAIL                    ``c_trace_keep_first_fail``        top/trace_modes
trace kept in LAST_FAIL                     ``c_trace_keep_last_fail``         top/trace_modes
trace kept in ALL                           ``c_trace_keep_all``               top/trace_modes
kept trace ending OK                        ``c_trace_kept_ok``                top/trace_modes
kept trace ending NO_MATCH (also after      ``c_trace_kept_no_match``          top/trace_modes
a CHECK cycle)
kept trace ending ILLEGAL_Y                 ``c_trace_kept_illegal_y``         top/irq_sources
kept trace ending TIMEOUT                   ``c_trace_kept_timeout``           top/trace_modes
kept trace ending BUDGET                    ``c_trace_kept_budget``            top/trace_modes
kept trace ending BANK_ERROR                ``c_trace_kept_bank_error``        top/trace_modes
periodic overrun                            ``c_periodic_overrun``             top/periodic_overrun
failing period                              ``c_periodic_fail``                top/periodic_stop
stop after the first failing period         ``c_periodic_stop``                top/periodic_stop
ABORT between periods                       ``c_periodic_abort_between``       top/periodic_abort_edge
SWAP during a periodic check                ``c_periodic_swap``                top/periodic_swap
BANK_ERROR from a selected candidate's      ``c_bank_error_candidate``         top/walker_reg_upset_hand
parity
BANK_ERROR from a checked copy's parity     ``c_bank_error_copy``              top/copy_window
==========================================  =================================  ==============================

Four directed top-level tests check the first boundary of a period's RUN and ABORT after a
failing period, each word's cycle against the period start (``walkat``) and ``busy`` where the
walker's timing fixes it; they have no cover point of their own:

======================================================  ================================
case                                                    test
======================================================  ================================
a re-check fails OVER_BUDGET between periods: the next  top/periodic_lost_flag
period's RUN is cancelled one cycle after its start,
one SUMMARY of 0 experiments
SWAP taken in the cycle before a period start: the      top/periodic_swap_start
experiment starts one cycle later on the new tree
RUNs longer than the period, a SWAP during a RUN: the   top/periodic_swap_pending
pending start comes with the swap requested
two ABORT words in the two cycles after a failing       top/periodic_abort_twice
period's verdict: one SUMMARY, busy low two cycles
after it is taken
======================================================  ================================
