=====================
lin_solve test plan
=====================

What the verification of lin_solve measures, and where. ``make coverage`` runs lin_solve's unit
and top-level tests again on coverage builds at the default parameter set (N = 8, M = 4, L = 2,
T_MAX = 16) and merges their databases into lin_solve's own, apart from twig_seq's; it fails if
lin_solve's RTL line or branch coverage is under 90 % or if a cover point below was never hit,
and prints one line each for lines, branches and cover points. The cover points are cover
properties in ``tb/lin_solve/chk/lin_solve_cover.sv``, bound into the top level as
``u_lin_solve_cover``; only that instance's counts are read. The test named is one that hits the
point, read from its own coverage database of a ``make coverage`` run; most points are hit by
several tests. Test names are ``<bench>/<test>`` of the benches' ``tests.txt``.

Only the RTL under ``rtl/lin_solve`` is measured: ``tb/lin_solve/coverage.vlt`` turns coverage
off for the benches, models and checkers, and holds no other exclusion. A point the suite does
not reach is left in the figure, not excluded. One such point is known: the ls_capture bench
instances ls_capture three times (CAPTURE_TIMEOUT = 1024, 1 and 65535), each instance with its
own coverage points, and one ``else`` branch point of ``ls_capture.sv`` (line 80) is never taken
by the instance at CAPTURE_TIMEOUT = 1 while the other two take it. At that parameter every
cycle without a sample ends a capture, so a gap count that goes up without ending the capture
cannot happen there. It is left in the branch figure.

The benches
===========

Every bench checks its unit cycle by cycle against a reference model written from
doc/lin_solve.rst (in the bench, or vectors of the Python model), under a cycle watchdog, with
random initial state (``--x-initial unique`` and ``+verilator+rand+reset+2``), a fixed seed per
test, and prints ``TEST PASSED`` only when every check passed. Each runs at both parameter sets
(``make ls_test``, ``make test``). A directed test also fails when the situation it is for did not
happen (for instance ``ls_cmd/abort`` fails if an ABORT phase was not reached).

============  ===================================================================================
bench         what it covers
============  ===================================================================================
ls_elim       row streams of the model with their query results, live rank and done fields;
              gaps between rows, ABORT with and without a running solve, reset mid-solve
ls_eqgen      the row walk of the model's windows; ABORT strobes, reset mid-walk
ls_cmd        every command; every ERROR reason with the spec's check order where two apply
              (UNKNOWN_OP before RANGE before BUSY before NO_DIM before NO_WINDOW); BUSY for
              every configuration command in a capture and in a solve, nothing written; READ of
              every matrix row, every window sample and DIM, matrix rows read back as written;
              ABORT idle, right after a CAPTURE, in its middle, in its last cycle, in the cycle
              of its end strobe, after its end, in the op_done cycle, and likewise in a solve;
              reply back-pressure; reserved bits set; the error count's saturation at 255 and
              CLEAR keeping it; reset with a reply waiting, in a capture and in a solve
ls_capture    three instances at CAPTURE_TIMEOUT = 1024, 1 and 65535: full-rate and gapped
              capture, T = 1 and T = T_MAX, samples after the end ignored; the timeout boundary
              of each instance on both sides (CAPTURE_TIMEOUT-1 empty cycles then a sample is
              taken, CAPTURE_TIMEOUT empty cycles end it), from the start and after a sample;
              ABORT in the first capture cycle, in a gap, in the cycle of the T-th sample and
              with nothing running; reset mid-capture and with the end strobe due; both window
              ports read back every sample, the consumer port in order
ls_report     every group status (UNIQUE, PARTIAL, INCONSISTENT, ABORTED before and during the
              query results and in the last row's cycle) and every CAPTURE status, word order
              and latency; replies between operations and behind operation words; random res
              back-pressure (every word compared while held); ABORTED ends and ABORT strobes
              while a word waits; reset with words waiting
top           the whole block against the model's case files and two hand-written cases
              (tb/lin_solve/top/README.rst)
============  ===================================================================================

Results
=======

=============================  ==============================  ==================================
feature                        cover point                     test that hits it
=============================  ==============================  ==================================
HEADER UNIQUE                  ``c_result_unique``             top/unique
HEADER PARTIAL                 ``c_result_partial``            top/lecture
HEADER INCONSISTENT            ``c_result_inconsistent``       top/inconsistent
HEADER ABORTED                 ``c_result_aborted``            top/abort_solve
CAPTURE CAPTURED               ``c_capture_captured``          top/targets
CAPTURE TIMEOUT                ``c_capture_timeout``           top/timeout
CAPTURE ABORTED                ``c_capture_aborted``           top/abort_capture
=============================  ==============================  ==================================

Rank and state words
====================

=============================  ==============================  ==================================
feature                        cover point                     test that hits it
=============================  ==============================  ==================================
rank 0 (PARTIAL)               ``c_rank_zero``                 top/dims
full rank (UNIQUE, rank = n)   ``c_rank_full``                 top/unique
full rank at n = N             ``c_rank_n_max``                top/unique
s(T) fully known, PARTIAL      ``c_final_known_partial``       top/random_1
no bit of s(0) or s(T) known   ``c_nothing_known``             top/random_1
=============================  ==============================  ==================================

Query results
=============

=============================  ==============================  ==================================
feature                        cover point                     test that hits it
=============================  ==============================  ==================================
s(0) bit determined            ``c_query_init_known``          top/lecture
s(0) bit determined as 1       ``c_query_init_known_one``      top/lecture_hand
s(0) bit not determined        ``c_query_init_unknown``        top/lecture
s(T) bit determined            ``c_query_final_known``         top/lecture
s(T) bit determined as 1       ``c_query_final_known_one``     top/lecture_hand
s(T) bit not determined        ``c_query_final_unknown``       top/lecture
=============================  ==============================  ==================================

Inconsistency
=============

==============================  ==============================  =================================
feature                         cover point                     test that hits it
==============================  ==============================  =================================
at the first equation (t = 0,   ``c_bad_first``                 top/bad_edges
output 0)
at the last equation (t = T-1,  ``c_bad_last``                  top/bad_edges
output m-1)
==============================  ==============================  =================================

Errors
======

=============================  ==============================  ==================================
feature                        cover point                     test that hits it
=============================  ==============================  ==================================
UNKNOWN_OP                     ``c_error_unknown_op``          top/errors
RANGE                          ``c_error_range``               top/errors
BUSY                           ``c_error_busy``                top/busy
NO_DIM                         ``c_error_no_dim``              top/errors
NO_WINDOW                      ``c_error_no_window``           top/errors
error count saturated at 255   ``c_errors_saturated``          top/error_count
=============================  ==============================  ==================================

READ and STATUS
===============

=============================  ==============================  ==================================
feature                        cover point                     test that hits it
=============================  ==============================  ==================================
READ A                         ``c_read_a``                    top/commands
READ B                         ``c_read_b``                    top/commands
READ C                         ``c_read_c``                    top/commands
READ D                         ``c_read_d``                    top/commands
READ SAMPLE                    ``c_read_sample``               top/tap_edges
READ DIM                       ``c_read_dim``                  top/commands
STATUS idle                    ``c_status_idle``               top/commands
STATUS in a capture            ``c_status_capture``            top/busy
STATUS in a solve              ``c_status_solve``              top/busy
=============================  ==============================  ==================================

ABORT in each phase
===================

==========================================  ==============================  =====================
feature                                     cover point                     test that hits it
==========================================  ==============================  =====================
ABORT with nothing to end                   ``c_abort_idle``                top/abort_capture
ABORT of a running capture                  ``c_abort_capture``             top/abort_capture
ABORT after the capture ended, before its   ``c_abort_capture_ended``       top/abort_capture
word was taken
ABORT of a solve in its equation rows       ``c_abort_solve_equations``     top/abort_solve
ABORT of a solve in its query rows          ``c_abort_solve_queries``       top/abort_solve
ABORT in a solve outside its rows (before   ``c_abort_solve_outside_rows``  top/abort_solve
the first, or while the group is sent)
==========================================  ==============================  =====================

Capture edges
=============

==========================================  ==============================  =====================
feature                                     cover point                     test that hits it
==========================================  ==============================  =====================
window of T = 1 captured                    ``c_window_one``                top/bad_edges
window of T = T_MAX captured                ``c_window_t_max``              top/lecture
sample taken after CAPTURE_TIMEOUT-1 empty  ``c_sample_at_timeout``         top/timeout
cycles
==========================================  ==============================  =====================

Dimensions of a SOLVE and the window kept
=========================================

==========================================  ==============================  =====================
feature                                     cover point                     test that hits it
==========================================  ==============================  =====================
n = 1                                       ``c_solve_n_one``               top/dims
n = N                                       ``c_solve_n_max``               top/dims
m = 1                                       ``c_solve_m_one``               top/dims
m = M                                       ``c_solve_m_max``               top/dims
l = 0                                       ``c_solve_l_zero``              top/dims
l = L                                       ``c_solve_l_max``               top/dims
a window solved again (no CAPTURE between)  ``c_solve_again``               top/abort_solve
==========================================  ==============================  =====================

Command flow and back-pressure
==============================

==========================================  ==============================  =====================
feature                                     cover point                     test that hits it
==========================================  ==============================  =====================
a command taken in the op_done cycle        ``c_cmd_at_op_done``            top/busy_edges
(still checked as busy)
a group word held by res back-pressure      ``c_group_stalled``             top/backpressure_1
a reply waiting behind an operation word    ``c_reply_behind_operation``    top/arbitration_hand
a reply waiting behind an ERROR word that   ``c_reply_behind_error``        top/error_stall
res holds (two replies owed)
==========================================  ==============================  =====================

Reset in operation
==================

A run starts with rst_n low from random state; only resets after the first one count.

==========================================  ==============================  =====================
state at reset                              cover point                     test that hits it
==========================================  ==============================  =====================
in a capture                                ``c_reset_capture``             top/reset
in a solve                                  ``c_reset_solve``               top/reset
a word valid on res                         ``c_reset_res_waiting``         top/reset
==========================================  ==============================  =====================
