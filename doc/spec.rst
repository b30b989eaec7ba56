=====================================
twig-seq: experiment sequencer
=====================================

:Version: 2.0 (walker successor prefetch and checked copies, failure trace, interrupt,
          periodic in-field check, 100 MHz target). Every 1.0 command, word and cycle figure
          stays valid unless this version changes it.

.. contents::
   :local:
   :depth: 2

Overview
========

twig-seq drives a scan-less finite state machine (the *target*) through a
stored, weighted, adaptive experiment tree. It applies input symbols on the
``x`` stream, reads the target's responses on the ``y`` stream, follows the
branch the response selects and reports a verdict: the leaf label (which
state the target started or ended in), or why it stopped. A second unit,
lin_chk, watches the input and outputs of a GF(2) linear block and checks
each applied input against the input reconstructed from the outputs.

The trees follow the successor-tree model of D. V. Speransky, *Lectures on
the Theory of Experiments with Finite Automata*, lecture "Experiments with
automata having a weighted input alphabet": a synchronizing tree is a single
path, homing and diagnostic trees are conditional. lin_chk is the
reconstruction circuit of the lecture "Linear automata essentially without
information loss" of the same book.

One clock ``clk`` (target 100 MHz on sky130hd at the slow corner; 50 MHz is
the floor every release closes), one synchronous active-low reset ``rst_n``
already synchronized by the SoC. No clock-domain crossing.

Release 2.0 adds, for unattended use in the field: a *failure trace* that
keeps the node, symbol and response of every step of a chosen experiment; a
registered, maskable *interrupt* ``irq``; and a *periodic in-field check*
that runs a quiet RUN every period and speaks only when something fails.
The walker's response-accept cycle no longer reads the tree bank: the
successors of the current node are prefetched into registers in the node's
first cycle, and the symbol weights and the output alphabet are used only
from parity-checked copies taken at experiment start.

twig_seq_apb, a second top level with an AMBA APB4 register front end on the command and result streams, is specified in doc/twig_seq_apb.rst.

Block diagram
=============

::

                 +--------------------------------------------------------------------+
   cmd --------->|  cmd_rx  --ctl_bank_if------------>  tree_bank                      |
                 |  | | | \                             ^  ^     | walk_bank_if       |
                 |  | | |  `--ctl_val_if--> validator --+  |     | (main port and     |
                 |  | | |                 (val_bank_if)    |     v  2^Y_W candidate  |
                 |  | | `--ctl_walk_if------------------> walker    header ports)    |
                 |  | |                                   ^ |  ^ <====> x / y  -----|--> x, <-- y
                 |  | +--ctl_per_if--> period_tmr --walk_per_if  |                   |
                 |  | +--ctl_trace_if--> trace_buf <--walk_trace_if                  |
                 |  | +--ctl_irq_if----> irq_ctl <== irq_evt_if (walker, cmd_rx,     |--> irq
                 |  |                       ^        period_tmr, trace_buf, lin_alarm) |
                 |  `--ctl_lin_if--> lin_chk <------------------------- lin tap -----|<-- lin_*
                 |  |                   |                                            |--> lin_rec_*, lin_alarm
                 |  v word_stream_if    v word_stream_if                             |
                 |  res_tx <------------------ word_stream_if (walker verdicts)      |
                 +--|-----------------------------------------------------------------+
                    v
                   res

======================  =============  ===========  ===========================================
interface               from           to           carries
======================  =============  ===========  ===========================================
``ctl_bank_if``         cmd_rx         tree_bank    shadow writes, CLEAR, swap request/ack,
                                                    active pointer, validated flags
``walk_bank_if``        walker         tree_bank    main read port on the walker's bank (with
                                                    parity bits), 2^Y_W candidate header
                                                    ports on the same bank, swap pending,
                                                    walker idle, active bank validated,
                                                    bank-error strobe
``val_bank_if``         validator      tree_bank    bank-selectable read port (with parity
                                                    bits), validated-flag write on the bank read
``ctl_val_if``          cmd_rx         validator    start with bank operand and budget, done
                                                    with result; READ requests and their data
``ctl_walk_if``         cmd_rx         walker       RUN (count, quiet, periodic), ABORT,
                                                    budget, fail clear; busy, state, repeats,
                                                    stray count, fail, bank-error event
``ctl_lin_if``          cmd_rx         lin_chk      row staging, commit request with k and its
                                                    acknowledge, self-test arm; armed, alarm,
                                                    mismatch count, readback of rows, k and
                                                    the armed injection
``ctl_per_if``          cmd_rx         period_tmr   period write, periodic arm (count, stop on
                                                    fail), ABORT; active, pending, period and
                                                    the three period counters for READ
``walk_per_if``         period_tmr     walker       periodic active, start of a period's RUN
                                                    with its count; RUN idle, RUN end with
                                                    failed and cut flags
``ctl_trace_if``        cmd_rx         trace_buf    trace mode write (re-arm); READ of the
                                                    trace header and of one entry
``walk_trace_if``       walker         trace_buf    experiment start, one record per step
                                                    (node, x, y), experiment end with its
                                                    verdict fields and index in the RUN
``ctl_irq_if``          cmd_rx         irq_ctl      mask write, write-one-to-clear; status,
                                                    mask and ``irq`` for READ
``irq_evt_if``          walker,        irq_ctl      one-cycle event strobes, one per interrupt
                        cmd_rx,                     source, and the ``lin_alarm`` level
                        period_tmr,
                        trace_buf
``word_stream_if`` x3   cmd_rx,        res_tx       32-bit result words, valid/ready
                        walker,
                        lin_chk
======================  =============  ===========  ===========================================

Every unit-to-unit *stream* (the three ``word_stream_if``) follows the usual
rule: valid never waits for ready, and data holds while valid is high and
ready is low. The other interfaces carry one-cycle strobes and levels; a
strobe is sent only when the receiver is known to be able to take it (the
rules are given per unit below).

Parameters
==========

Each parameter is checked at elaboration by the top level; a value outside
its range stops elaboration with an error.

===============  =======  ===========  =============================================
parameter        default  range        meaning
===============  =======  ===========  =============================================
``X_W``          2        1..4         input symbol width; 2^X_W symbols
``Y_W``          2        1..4         response width; 2^Y_W branches per node
``NODES``        32       2..32        nodes per bank
``W_W``          4        1..8         symbol weight width
``M``            4        1..8         outputs of the linear block
``L``            2        1..8         inputs of the linear block
``K_MAX``        4        1..8         largest reconstruction order; M*K_MAX <= 24
``TIMEOUT_CYC``  256      2..65535     response timeout, cycles (see "Timeout")
``LABEL_W``      5        1..8         leaf label width
``RUN_W``        8        1..8         RUN count width
===============  =======  ===========  =============================================

Derived widths:

===========  ===================================  =========  ================================
name         definition                           default    used for
===========  ===================================  =========  ================================
``NODE_W``   clog2(NODES)                         5          node index
``VAL_W``    max(NODE_W, LABEL_W)                 5          branch value (child or label)
``SUM_W``    clog2(NODES*(2^W_W-1)+1)             9          weight sum, budget, path weight
``STEP_W``   clog2(NODES+1)                       6          step count
===========  ===================================  =========  ================================

A path visits strictly increasing node indices, so an experiment applies at
most NODES symbols and weighs at most NODES*(2^W_W-1). Command and result
fields have fixed positions, sized for the largest value of each range; a
smaller parameter only narrows what a field may legally hold.

Ports
=====

=====================  ===  ==========  ==============================================
port                   dir  width       meaning
=====================  ===  ==========  ==============================================
``clk``                in   1           clock, 100 MHz target, 50 MHz floor
``rst_n``              in   1           synchronous reset, active low
``cmd_valid``          in   1           command word valid
``cmd_ready``          out  1           command word taken when both high
``cmd_data``           in   32          command word
``res_valid``          out  1           result word valid
``res_ready``          in   1           result word taken when both high
``res_data``           out  32          result word
``x_valid``            out  1           input symbol to the target valid
``x_ready``            in   1           target takes the symbol
``x_data``             out  X_W         input symbol
``y_valid``            in   1           target response valid
``y_ready``            out  1           high out of reset (responses are always taken)
``y_data``             in   Y_W         response
``lin_valid``          in   1           linear-block sample valid (no ready)
``lin_u``              in   L           input applied to the linear block in this sample
``lin_y``              in   M           its outputs in this sample
``lin_rec_valid``      out  1           one record per sample
``lin_rec_u``          out  L           reconstructed input
``lin_rec_checked``    out  1           the record was compared with the applied input
``lin_rec_mismatch``   out  1           checked and different
``lin_alarm``          out  1           sticky mismatch alarm, cleared by SET_LIN
``busy``               out  1           a RUN is in progress
``fail``               out  1           sticky: a walker verdict other than OK was made;
                                        cleared by CLEAR_FAIL
``irq``                out  1           interrupt, level: OR of the sticky interrupt
                                        status bits under their mask (see "irq_ctl")
=====================  ===  ==========  ==============================================

Every output comes from a register. No path runs combinationally from an
input port to an output port. After reset: ``cmd_ready`` high, ``res_valid``,
``x_valid``, ``lin_rec_valid``, ``lin_alarm``, ``busy``, ``fail`` and ``irq``
low,
``y_ready`` high from the first cycle after reset.

The x stream is valid/ready with two exceptions, both ends of an experiment:
when it times out while waiting for ``x_ready`` (the target is considered
hung), and when the walker finds a parity error in the node whose symbol it
presents (see "walker"). Then ``x_valid`` falls without a transfer; on no
other stream does a valid fall untaken.

Storage
=======

Each bank (A and B) holds:

=================  ========================  =========================================
item               size                      reset / CLEAR
=================  ========================  =========================================
node header        NODES x (3 + X_W)         cleared: used 0, sync 0, x 0, parity 0
                   (used, sync, x, parity)
branch slot        NODES x 2^Y_W x           not reset; WR_NODE writes every slot of
                   (2 + VAL_W + 1)           its node to NONE, value 0, parity 0
                   (kind, value, parity)
symbol weights     2^X_W x (W_W + 1)         cleared (no symbol in the alphabet)
                   (weight, parity)
output alphabet    2^Y_W + 1                 cleared (no legal response)
                   (set, parity)
validated flag     1                         cleared
=================  ========================  =========================================

Parity. Every stored item carries one even-parity bit, computed from the
write data when the item is written, so no write reads the bank first: the
parity bit is the XOR of the item's bits, and a good item's bits and parity
XOR to 0. The items are the node header (used, sync, x), each branch slot
(kind, value), each symbol weight and the output alphabet. The all-zero
reset and CLEAR state has good parity, so every header, weight and the
alphabet are checkable from reset on; a branch slot is checkable once its
node has been written. Only a single flipped bit per item is certain to be
seen. The validated flag is control state, not covered.

A branch written NONE stores value 0, whatever the command's value field.
The active pointer names the bank the walker runs; the other bank is the
shadow. Reset points at bank A and clears both banks as CLEAR does. Every
write to a bank and CLEAR clear that bank's validated flag, and so do a
walker BANK_ERROR and a failed VALIDATE of that bank. The flag travels with
its bank, so a second SWAP rolls back to the previous tree.

Branch kinds: ``NONE`` = 0, ``CHILD`` = 1 (value is the child node),
``LEAF`` = 2 (value is the leaf label). At a sync node only branch 0 is
used, whatever the response.

Command encoding
================

Every command is one 32-bit word. ``[31:28]`` is the opcode. ``[27]`` is the
bank for the commands that name one (0 = A, 1 = B). Bits not listed are
reserved: the host writes 0 and twig-seq ignores them.

::

   31   28 27 26  24 23     20 19  16 15  12 11   8 7     0
  +------+--+------+---------+------+------+------+-------+
  | opc  |bk| row  |                                       |  layout per command below
  +------+--+------+---------+------+------+------+-------+

===========  ========  ===========================================================  ==================================================================================
command      opcode    fields                                                       range checks (RANGE error)
===========  ========  ===========================================================  ==================================================================================
NOP          0x0       none
CLEAR        0x1       bank [27]
SET_WEIGHT   0x2       bank [27], x [11:8], w [7:0]                                 x >= 2^X_W, w >= 2^W_W
SET_YALPHA   0x3       bank [27], set [15:0]; bit y set: y legal                    a set bit at or above 2^Y_W
WR_NODE      0x4       bank [27], node [20:16], sync [12], x [11:8]                 node >= NODES, x >= 2^X_W
WR_BRANCH    0x5       bank [27], node [20:16], y [15:12], kind [9:8], value [7:0]  node >= NODES, y >= 2^Y_W, kind = 3, CHILD value >= NODES, LEAF value >= 2^LABEL_W
SET_BUDGET   0x6       b [15:0]                                                     b >= 2^SUM_W
SET_LIN_ROW  0x7       row [26:24], mask [23:0]                                     row >= L, a set mask bit at or above M*K_MAX
SET_LIN      0x8       k [3:0]                                                      k > K_MAX
VALIDATE     0x9       active [0]: 0 the shadow bank, 1 the active bank
SWAP         0xA       none
RUN          0xB       stop [14], periodic [13], quiet [12], n [7:0]                n = 0, n >= 2^RUN_W
ABORT        0xC       none
STATUS       0xD       none
READ         0xE       bank [27], row [26:24], item [23:21], node [20:16],          per item: node >= NODES, y >= 2^Y_W, x >= 2^X_W, row >= L (only the fields the item uses)
                       y [15:12], x [11:8]
CLEAR_FAIL   0xF, 0x0  sub-opcode [27:24] = 0
LIN_TEST     0xF, 0x1  sub-opcode [27:24] = 1, bits [7:0]                           bits = 0, a set bit at or above L
TRACE_MODE   0xF, 0x2  sub-opcode 2, mode [1:0]: 0 OFF, 1 FIRST_FAIL, 2 LAST_FAIL,
                       3 ALL
IRQ_MASK     0xF, 0x3  sub-opcode 3, mask [15:0] (bit per source, see "irq_ctl")    a set bit at or above IRQ_N (9)
IRQ_CLEAR    0xF, 0x4  sub-opcode 4, bits [15:0]; a 1 clears that status bit        a set bit at or above IRQ_N (9)
SET_PERIOD   0xF, 0x5  sub-opcode 5, period [23:0] in cycles                        period < PERIOD_MIN (64), 0 included
READ_EXT     0xF, 0x6  sub-opcode 6, item [23:20], index [4:0]                      item > 8; TRACE_ENTRY: index >= NODES
(unknown)    0xF, 0x7  sub-opcode [27:24] = 7..15                                   UNKNOWN_OP error
             .. 0xF
===========  ========  ===========================================================  ==================================================================================

Opcode 0xF is a page of sub-commands selected by ``[27:24]``; sub-opcodes
0 to 6 are defined (2 to 6 since version 2.0), 7 to 15 are unknown opcodes.

RUN's periodic bit starts a periodic in-field check (see "period_tmr"): a
RUN of n is quiet whatever bit 12 says, and with stop = 1 the check ends
after its first failing period. Without periodic, bit 14 is reserved.

READ_EXT items (``[23:20]``), all answered by an extended report (see
"Result words"):

====  ===============  ======================================================
item  name             answers
====  ===============  ======================================================
0     TRACE_HDR        mode, kept, frozen, sequence, status, RUN index and
                       length of the kept trace
1     TRACE_VERDICT    leaf and weight sum of the kept trace's verdict
2     TRACE_ENTRY      entry ``index`` of the kept trace: node, x, y
3     IRQ              interrupt status, mask and the ``irq`` output
4     PERIOD           the period register
5     PER_DONE         period RUNs ended since reset (saturating, 24 bits)
6     PER_FAILED       period RUNs that had a non-OK verdict (saturating)
7     PER_OVERRUN      period starts that found the previous RUN still going
                       or not yet started, or that met an ABORT strobe
                       (saturating)
8     STATE2           periodic check active, start pending, stop flag and
                       count; trace mode, kept, frozen and recording; stop
                       on fail and count keep the last check's values while
                       no check is active (0 after reset)
====  ===============  ======================================================

READ items (``[23:21]``) and the fields each uses:

====  ==========  ===================  ===============================================
item  name        fields               answers (report kind, see "Result words")
====  ==========  ===================  ===============================================
0     LIN_K       none                 SCALAR: committed k, armed self-test and bits
1     NODE        bank, node           NODE: used, sync, x, parity error
2     BRANCH      bank, node, y        BRANCH: kind, value, parity error
3     WEIGHT      bank, x              WEIGHT: weight, parity error
4     YALPHA      bank                 YALPHA: output alphabet, parity error
5     BUDGET      none                 SCALAR: budget
6     ROW_STAGED  row                  ROW_STAGED: the staged mask of the row
7     ROW_ACTIVE  row                  ROW_ACTIVE: the committed mask of the row
====  ==========  ===================  ===============================================

READ may name either bank, active or shadow, at any time, also while a RUN
is in progress: it goes through the validator's read port (idle whenever
cmd_rx executes a command, as VALIDATE stalls the command stream), so it
never touches the walker's port. A NODE or BRANCH read of a node that was
never written since reset or CLEAR returns its stored bits as they are (a
branch slot of such a node is not reset, so its value has no meaning).

For NONE the value field is ignored. SET_LIN_ROW mask bit ``d*M + j``
selects output ``y_(j+1)`` at window position ``d`` (0 is the oldest
sample of the window), so ``y1(0)`` is bit 0 and ``y4(1)`` is bit 7 at M=4.
Mask bits at window positions ``d >= k`` of the committed order are not
used.

What each command does:

=============  ==============================================================================
command        effect
=============  ==============================================================================
NOP            nothing
CLEAR          the bank: no node used, all weights 0, empty output alphabet, not validated
SET_WEIGHT     weight of symbol x in the bank; weight 0 takes x out of the input alphabet
SET_YALPHA     the bank's output alphabet
WR_NODE        node's symbol and sync flag, marks it used, sets all its branches to NONE
WR_BRANCH      one branch of a node (the node need not be used yet)
SET_BUDGET     the weight budget; live, each experiment takes it at its start. Reset value is
               2^SUM_W-1
SET_LIN_ROW    stages one row of lin_chk's XOR network; staged rows are kept across commits
SET_LIN        commits the staged rows with order k and arms lin_chk (k = 0 disarms);
               clears lin_alarm and the mismatch count
VALIDATE       checks the shadow bank, or with active = 1 re-checks the active bank while
               experiments run (an in-field check); one VALIDATE report word, pass or fail
SWAP           makes the shadow bank active at the next experiment boundary
RUN            n experiments back to back on the active bank, one verdict each; with
               quiet = 1 only the non-OK verdicts and one SUMMARY word at the end
ABORT          cancels the repeats of the current RUN not yet started; no effect when idle
STATUS         one STATUS report word, showing every earlier command's effect
READ           one report word with the item named, showing every earlier command's effect
CLEAR_FAIL     clears the ``fail`` output and the sticky bank-error bit of STATUS
LIN_TEST       arms lin_chk's one-shot self-test: the next checked record has the given
               bits of its reconstructed input inverted (see "lin_chk")
TRACE_MODE     sets the trace mode and re-arms the trace: the kept trace and the frozen
               flag are cleared (see "trace_buf")
IRQ_MASK       sets the interrupt mask (1 = the source raises ``irq``); 0 out of reset
IRQ_CLEAR      clears the interrupt status bits given (write-one-to-clear); an event at
               the same edge keeps its bit set
SET_PERIOD     the period of the periodic check in cycles, start to start; reset value
               2^24-1; takes effect at the next period start
READ_EXT       one extended report word with the item named, showing every earlier
               command's effect
RUN periodic   starts the periodic check: a quiet RUN of n now and one every period
               (see "period_tmr"); refused with PERIODIC while a check is active
=============  ==============================================================================

Command flow
------------

cmd_rx takes at most one word per cycle. ``cmd_ready`` is registered. It is
low while a taken command is still in progress:

* a command that produces a word (error, VALIDATE report, STATUS report,
  READ or READ_EXT report) holds ``cmd_ready`` low until res_tx has taken
  the word;
* VALIDATE holds it low until the validator has answered and its report is
  taken;
* SWAP holds it low until the pointer has flipped (``swap_ack``);
* SET_LIN holds it low until lin_chk has committed (``commit_ack``), which
  waits while lin_chk holds an untaken LIN_MISMATCH report (see "lin_chk").

All other commands (writes, SET_WEIGHT, SET_YALPHA, SET_BUDGET,
SET_LIN_ROW, RUN, ABORT, NOP, CLEAR_FAIL, LIN_TEST, TRACE_MODE, IRQ_MASK,
IRQ_CLEAR, SET_PERIOD) leave ``cmd_ready`` high, so a stream of them runs
at one word per cycle. Nothing is reordered. A periodic check does not
stall the command stream: every command but RUN runs during it as it does
between RUNs.

Because READ, VALIDATE and SWAP each hold the command stream until they are
done, a READ or a VALIDATE is always wholly before or wholly after a swap:
neither can be in progress in the cycle a swap is taken. The bank a
VALIDATE checks (shadow or active) is resolved from the pointer in the
cycle the validator starts, and READ names its bank absolutely.

cmd_rx acts on the units through registered one-cycle strobes: a command
word taken in cycle e drives its strobe (``wr_valid``, ``run_start``,
``run_abort``, ``row_wr``, ``start``, ``fail_clr``, ``inj_arm``, the READ
request, and since 2.0 ``mode_wr``, ``mask_wr``, ``clr``, ``period_wr`` and
``arm``) in cycle e+1, and the unit acts at the end of cycle e+1. A periodic
RUN drives ``run_start`` (with ``run_periodic``) and ``arm`` together, and
ABORT drives ``run_abort`` and period_tmr's ``abort`` together.

The decode keeps the one-cycle figure at 100 MHz by loading the payload
registers of the strobes (write fields, RUN count, row, k, READ fields,
self-test bits, mode, mask, period) on every word taken, whatever the
checks decide: a payload is read only with its strobe, so a rejected word's
payload is never used, and only the strobes and the state registers (the
budget among them) wait for the range and state checks. SET_LIN
raises the level ``commit`` from cycle e+1 until ``commit_ack``; with no
report held by lin_chk and no first mismatch in cycle e+1 the commit takes
effect at the end of cycle e+1: lin samples taken up to cycle e+1 belong to
the old configuration, the first sample of the new one is taken in cycle
e+2 or later, and ``cmd_ready`` is high again in cycle e+2.

With res free and no other source waiting, an error word is valid on res in
cycle e+2, a STATUS or READ_EXT report or a READ of LIN_K, BUDGET or a row
in e+3, and a READ of a bank item in e+4 (through the validator's read
port); a VALIDATE report follows the pass.

Customer example, encoded
-------------------------

After reset bank A is active, so the tree is written to bank B. The
example as given leaves the output alphabet empty, in which case every
response is ILLEGAL_Y; the SET_YALPHA word below makes all four responses
legal.

=====  ============  ====================================================
word   hex           meaning
=====  ============  ====================================================
1      ``28000001``  SET_WEIGHT B x=0 w=1
2      ``28000102``  SET_WEIGHT B x=1 w=2
3      ``28000203``  SET_WEIGHT B x=2 w=3
4      ``3800000F``  SET_YALPHA B {0,1,2,3}
5      ``48000100``  WR_NODE B node=0 x=1 sync=0
6      ``58000103``  WR_BRANCH B node=0 y=0 CHILD 3
7      ``58001205``  WR_BRANCH B node=0 y=1 LEAF 5
8      ``48031000``  WR_NODE B node=3 x=0 sync=1
9      ``58030201``  WR_BRANCH B node=3 y=0 LEAF 1
10     ``60000028``  SET_BUDGET 40
11     ``70000081``  SET_LIN_ROW 0: y1(0) ^ y4(1)
12     ``71000022``  SET_LIN_ROW 1: y2(0) ^ y2(1)
13     ``80000002``  SET_LIN k=2
14     ``90000000``  VALIDATE, answered ``86000003`` (pass, bank B, heaviest path 3)
15     ``A0000000``  SWAP
16     ``B0000010``  RUN 16
=====  ============  ====================================================

Branches 2 and 3 of node 0 are NONE after WR_NODE, so ``br={2:NONE,
3:NONE}`` needs no word. The heaviest path is node 0 (x=1, weight 2) then
node 3 (x=0, weight 1): 3, within the budget 40.

Result words
============

Every result word names its own type in ``[31:30]``, and below that its
kind, so it can be decoded without knowing which command it answers:

=======  =======  ============  ===========================  ========================
[31:30]  [29:28]  type          kind field                   sources
=======  =======  ============  ===========================  ========================
0        any      verdict       status ``[29:27]``           walker, lin_chk
1        0        error         reason ``[27:24]``           cmd_rx
1        1        ext. report   item ``[27:24]``             cmd_rx (READ_EXT), 2.0
1        2, 3     (none)        never sent
2        any      report        report kind ``[29:27]``      cmd_rx (VALIDATE, READ)
3        any      STATUS        none                         cmd_rx
=======  =======  ============  ===========================  ========================

The error word always had ``[29:28]`` = 0, so the extended report of 2.0
fits beside it without changing any 1.0 word.

Verdict (walker), every status but LIN_MISMATCH and SUMMARY::

   31 30 29  27 26      19 18          6 5     0
  +-----+------+----------+-------------+-------+
  | 00  |status|   leaf   |  weight_sum |  steps|
  +-----+------+----------+-------------+-------+

``leaf`` is the label for OK and the node where the experiment ended for
every other status (for BANK_ERROR the node whose entry failed its parity
check). ``weight_sum`` and ``steps`` count the symbols actually applied
(taken by the target).

SUMMARY (walker, status 7), the last word of a quiet RUN::

   31 30 29  27 26      19 18      11 10   8 7        0
  +-----+------+----------+----------+------+----------+
  | 00  | 111  | completed|  non_ok  |fstat |  fleaf   |
  +-----+------+----------+----------+------+----------+

``completed`` is the number of experiments of the RUN that ended in a
verdict (shown or not), ``non_ok`` how many of them were not OK, and
``fstat``/``fleaf`` the status and leaf field of the first non-OK verdict
(both 0 when ``non_ok`` is 0). Both counts fit, as a RUN has at most
2^RUN_W-1 <= 255 experiments.

LIN_MISMATCH verdict (lin_chk, status 5)::

   31 30 29  27 26 25                  8 7      0
  +-----+------+--+---------------------+--------+
  | 00  | 101  |IJ|       sample        |  bits  |
  +-----+------+--+---------------------+--------+

``IJ`` is 1 when the mismatching record is the one LIN_TEST inverted.
``sample`` is the index of the sample carrying the mismatching input,
counted from 0 at the first sample after the SET_LIN that armed the
checker, saturating at 2^18-1. ``bits`` is the applied input XOR the
(possibly inverted) reconstructed input, ``[L-1:0]``, upper bits 0.

Error word (cmd_rx)::

   31 30 29 28 27  24 23  20 19  16 15            0
  +-----+-----+------+------+------+---------------+
  | 01  | 00  |reason|opcode| sub  |       0       |
  +-----+-----+------+------+------+---------------+

``sub`` is the command's ``[27:24]`` for opcode 0xF, 0 otherwise.

Reports (cmd_rx, type 2), by kind ``[29:27]``; fields not shown are 0::

  kind 0  VALIDATE
   31 30 29 27 26 25 24 23  20 19 18 17   13 12          0
  +-----+-----+--+--+--+------+-----+-------+-------------+
  | 10  | 000 |P |BK|RC|reason|  0  |  node |   weight    |
  +-----+-----+--+--+--+------+-----+-------+-------------+

  kind 1  NODE                          kind 2  BRANCH
   26 bank, 25 perr, 20:16 node,         26 bank, 25 perr, 20:16 node,
   8 used, 4 sync, 3:0 x                 15:12 y, 9:8 kind, 7:0 value

  kind 3  WEIGHT                        kind 4  YALPHA
   26 bank, 25 perr, 11:8 x, 7:0 w       26 bank, 25 perr, 15:0 set

  kind 5  SCALAR                        kind 6 ROW_STAGED, kind 7 ROW_ACTIVE
   26:24 item: 0 BUDGET, 1 LIN_K         26:24 row, 23:0 mask
   BUDGET: 15:0 budget
   LIN_K:  23:16 self-test bits, 8 self-test armed, 3:0 k

VALIDATE: ``P`` is 1 on a pass, ``BK`` the bank that was checked (0 = A),
``RC`` 1 for a re-check of the active bank. On a pass reason and node are 0
and weight is the heaviest root-to-leaf path weight. On a fail, node is the
first faulty node found and weight is the heaviest path weight for
OVER_BUDGET, 0 otherwise.

READ: ``perr`` is 1 when the item read fails its parity check. ROW_ACTIVE
returns the committed row as the checker uses it: mask bits at window
positions ``d >= k`` read 0, and every row reads 0 while k = 0. LIN_K's
self-test bits and armed flag show a LIN_TEST not yet applied.

Extended reports (cmd_rx, type 1 with ``[29:28]`` = 1, READ_EXT), by item
``[27:24]``; fields not shown are 0::

   31 30 29 28 27  24 23                                            0
  +-----+-----+------+----------------------------------------------+
  | 01  | 01  | item |                  payload                     |
  +-----+-----+------+----------------------------------------------+

  item 0  TRACE_HDR                     item 1  TRACE_VERDICT
   23:22 mode, 21 kept, 20 frozen,       23:16 leaf, 15:14 seq,
   19:18 seq, 17:15 status,              12:0 weight_sum
   14:7 index, 5:0 length

  item 2  TRACE_ENTRY                   item 3  IRQ
   23:22 seq, 21 valid, 20:16 node,      23 irq, 20:12 mask,
   14:10 index, 8 has_y, 7:4 y, 3:0 x    8:0 status

  items 4..7  PERIOD, PER_DONE,         item 8  STATE2
   PER_FAILED, PER_OVERRUN               23 periodic active, 22 start pending,
   23:0 value                            21 stop on fail, 20:19 trace mode,
                                         18 kept, 17 frozen, 16 recording,
                                         7:0 count n of the periodic RUN

TRACE_HDR, TRACE_VERDICT and TRACE_ENTRY describe the *kept* trace only (see
"trace_buf"); ``kept`` = 0 means none is held, and then every other field is
0 (TRACE_HDR's ``mode`` and TRACE_ENTRY's ``index`` too; STATE2 shows the
mode) and TRACE_ENTRY's ``valid`` is 0. ``valid`` is also 0 for an index at
or above the kept trace's length, and then node, ``has_y``, y and x are 0. ``seq`` counts the traces kept (modulo 4):
a host that reads the header and then the entries sees the same ``seq``
in each word, or knows that a newer trace replaced the one it was reading.
``status``, ``leaf`` and ``weight_sum`` are the verdict fields of the traced
experiment, ``index`` its position in its RUN (1 for the first), and
``length`` its number of steps (its verdict's ``steps``). ``has_y`` = 0
marks a step whose symbol was taken and whose response never came (TIMEOUT,
or BANK_ERROR after the symbol was taken); ``y`` is 0 then.

STATUS report (cmd_rx)::

   31 30 29 28 27 26 25 24      17 16 15 14 13 12     7 6      0
  +-----+--+--+--+-----+----------+--+--+--+--+--------+--------+
  | 11  |AB|VA|VB| ws  | repeats  |LA|AL|FL|BE| lincnt |  stray |
  +-----+--+--+--+-----+----------+--+--+--+--+--------+--------+

=========  ================================================================
field      meaning
=========  ================================================================
AB         active bank (0 = A)
VA, VB     validated flags of banks A and B
ws         walker state: 0 idle, 1 running, 2 holding a verdict, 3 holding
           a SUMMARY
repeats    experiments of the current RUN not yet started
LA         lin_chk armed (k > 0)
AL         lin_alarm
FL         the ``fail`` output
BE         sticky bank error: a walker BANK_ERROR or a VALIDATE PARITY or
           TABLE_PARITY fail since reset or the last CLEAR_FAIL
lincnt     mismatches after the reported one since the last SET_LIN,
           saturating at 63
stray      responses dropped because no experiment waited for them,
           saturating at 127; cleared by reset only
=========  ================================================================

Code tables
-----------

======  ==============  ============================================
status  name            meaning
======  ==============  ============================================
0       OK              reached a LEAF; leaf = label
1       NO_MATCH        the response selected a NONE branch
2       ILLEGAL_Y       the response is outside the output alphabet
3       TIMEOUT         no x_ready or no response in time
4       BUDGET          the next symbol would exceed the budget
5       LIN_MISMATCH    lin_chk found a mismatch (lin_chk only)
6       BANK_ERROR      a parity error in an entry the experiment used
7       SUMMARY         end of a quiet RUN (layout above)
======  ==============  ============================================

======  =================  ==============================================
reason  error              command
======  =================  ==============================================
1       UNKNOWN_OP         sub-opcode 7..15 of opcode 0xF (2..15 in 1.0)
2       RANGE              a field outside its range (table above)
3       ACTIVE_BANK        CLEAR, SET_WEIGHT, SET_YALPHA, WR_NODE or
                           WR_BRANCH naming the active bank
4       NOT_VALIDATED      SWAP while the shadow bank is not validated
5       BUSY               RUN while a RUN is in progress (also in the
                           cycle after a RUN word)
6       NO_TREE            RUN while the active bank is not validated
7       NOT_ARMED          LIN_TEST while lin_chk is disarmed (k = 0)
8       PERIODIC           RUN (periodic or not) while a periodic check
                           is active (also in the cycle after a periodic
                           RUN word) (2.0)
======  =================  ==============================================

Checks are made in this order and the first that fails names the reason:
UNKNOWN_OP, RANGE, then the state checks (ACTIVE_BANK; NOT_VALIDATED;
PERIODIC before BUSY before NO_TREE; NOT_ARMED).

======  =================  ==============================================
reason  VALIDATE fail      node reported
======  =================  ==============================================
1       BAD_SYMBOL         a used node whose symbol has weight 0
2       BAD_CHILD          a used node with a CHILD branch naming an
                           unused node or a node index not above its own
3       NO_ROOT            node 0 is not used (node = 0)
4       OVER_BUDGET        heaviest path above the budget (node = 0)
5       PARITY             a node whose header, or a branch slot of a
                           used node, fails its parity check
6       TABLE_PARITY       a symbol weight or the output alphabet fails
                           its parity check (node = 0)
======  =================  ==============================================

Error policy
============

=======================================  ===================================  ================
bad input                                result                               walker
=======================================  ===================================  ================
unknown opcode                           error UNKNOWN_OP, command dropped    not affected
field out of range                       error RANGE, command dropped         not affected
write or CLEAR naming the active bank    error ACTIVE_BANK, nothing written   not affected
SWAP of an unvalidated shadow bank       error NOT_VALIDATED, no swap         not affected
RUN while a RUN is in progress           error BUSY, the running RUN goes on  not affected
RUN with the active bank not validated   error NO_TREE                        stays idle
LIN_TEST while lin_chk is disarmed       error NOT_ARMED                      not affected
RUN while a periodic check is active     error PERIODIC, the check goes on    not affected
SET_PERIOD below PERIOD_MIN (or 0)       error RANGE, period unchanged        not affected
READ_EXT of an unknown item, or of a     error RANGE                          not affected
trace entry index >= NODES
checked copy of the weights or the       verdict BANK_ERROR at the node the   back to idle,
alphabet fails parity (any cycle of an   experiment is at, flag cleared, BE   repeats cancelled
experiment)                              set                                  periodic check ends
failing period of a periodic check       its non-OK verdicts and SUMMARY,     next period as
                                         ``fail``, irq PERIOD_FAIL            scheduled
period start while the previous RUN      overrun counted, irq OVERRUN; the    RUNs never
still runs (or has not started)          RUN starts when the previous ends    overlap
                                         (a period start that meets an
                                         ABORT strobe counts too; no RUN
                                         follows it)
tree fault found by VALIDATE (shadow)    fail report, flag cleared, BE set    not affected
                                         for PARITY and TABLE_PARITY
fault found by a re-check of the active  fail report, flag cleared, BE set    repeats not yet
bank (VALIDATE active = 1)               for PARITY and TABLE_PARITY          started cancelled
parity error in an entry an experiment   verdict BANK_ERROR, active bank's    back to idle,
uses                                     flag cleared, BE set                 repeats cancelled
response outside the output alphabet     verdict ILLEGAL_Y                    back to idle
NONE branch selected                     verdict NO_MATCH                     back to idle
no x_ready or no response in time        verdict TIMEOUT                      back to idle
next symbol over the budget              verdict BUDGET, symbol not applied   back to idle
response with no experiment waiting      dropped, stray count + 1             not affected
lin_chk mismatch (first after arming)    LIN_MISMATCH verdict, lin_alarm      not affected
any walker verdict other than OK         ``fail`` rises (sticky)              as above
=======================================  ===================================  ================

Every rejected command gives exactly one error word and has no other
effect. "Back to idle" means: the verdict waits in the walker until res_tx
takes it, then the walker is idle at the root, or starts the next repeat.

Units
=====

tree_bank
---------

Two flop banks and the active pointer. One write port (``ctl_bank_if``):
``wr_valid`` is a one-cycle strobe and the write happens at that edge, with
the parity bits computed from the write data. tree_bank itself refuses a
write or CLEAR naming the active bank (it does nothing), whatever cmd_rx
checked. Two combinational read ports, each returning stored bits and
parity bits as they are (the readers check parity): the walker's on
``rd_bank`` (the bank the walker latched), and the validator's on its own
``rd_bank``, either bank. Both return the node entry, the symbol weights and
the output alphabet. Beside the walker's main port, 2^Y_W *candidate
header ports* on the same ``rd_bank``: port y returns used, sync, symbol
and header parity of the node ``cand_node[y]`` names (see "walker",
successor prefetch). Every read port is a plain multiplexer on the flops.
A candidate port naming a node at or above NODES (a CHILD value the walker
rejects by ``in_range``; possible only when NODES is not a power of two)
returns an all-zero header.

Swap: cmd_rx holds ``swap_req`` until ``swap_ack``. tree_bank raises
``swap_ack`` (combinational) and flips the pointer at the same edge in a
cycle where ``swap_req`` and ``walker_idle`` are both high. It passes
``swap_req`` to the walker as ``swap_pending``; the walker does not start an
experiment in a cycle where ``swap_pending`` is high, so the flip and the
walker's latch of the pointer never fall in the same cycle.

Validated flags. ``val_bank_if.set_valid`` carries the result of a pass on
the bank the validator read (``set_bank``): a fail clears that bank's flag;
a pass sets it only if that bank is the shadow bank at that edge, so a
re-check of the active bank can clear its flag but never set it (a bank
found bad while active stays out of use until it has been swapped out,
rewritten and validated). ``walk_bank_if.bank_err`` clears the flag of the
walker's bank.

Same-edge rules:

===========================================  =====================================================
at one edge                                  outcome
===========================================  =====================================================
write or CLEAR and swap taken                the write is refused (neither bank changes) and the
                                             pointer flips; cmd_rx never sends the two together
                                             (SWAP stalls the command stream), the refusal keeps
                                             bank isolation independent of that
write and ``set_valid`` on the same bank     the write wins: the flag is cleared, as the pass did
                                             not see the written value
``bank_err`` and ``set_valid`` pass on the   the flag is cleared
same bank
``set_valid`` and swap taken                 ``set_bank`` names the bank read; pass sets it only
                                             if it is the shadow before the flip
===========================================  =====================================================

validator
---------

On ``start`` it latches the bank to check (``active`` = 0: the shadow bank,
1: the active bank, both from the pointer in that cycle) and walks it from
node NODES-1 down to node 0, one node per cycle. In the cycle of ``start`` it
checks the parity of the symbol weights and the output alphabet
(TABLE_PARITY). For every node n, in pass order:

* PARITY if the header fails its parity check (every node: a header is
  checkable from reset), or if n is used and any of its branch slots does
  (every slot, also at a sync node, as WR_NODE wrote them all);
* for a used node, BAD_SYMBOL if the weight of x(n) is 0;
* for a used node, BAD_CHILD if a CHILD branch names a node c that is
  unused or has c <= n (at a sync node only branch 0 is checked);
* h(n) = w(x(n)) + max over branches of h(c) for CHILD, 0 for LEAF and
  NONE (at a sync node branch 0 only). h is kept in SUM_W bits; it cannot
  overflow, as a path has at most NODES nodes.

Then node 0 must be used (NO_ROOT) and h(0) must not exceed the budget
(OVER_BUDGET). The first fault found, in the order of the pass, ends the
pass. ``done`` follows within NODES+4 cycles of ``start`` (NODES+2 in 1.0).
Since 2.0 the pass has five stages: fetch, look-up (the checks and the
stored h of each child), the maximum over the branches (one compare deep up
to 2^Y_W = 4), sum, and the compare of h(0) with the budget. In 1.0 the maximum, the sum, its forwarding to the
next node's look-up and the compare shared one cycle, which does not fit
10 ns. A child whose h is not stored yet (the node one, two or three
above, still in the pipeline; an h is stored one cycle after its sum) is
flagged in the look-up and takes a registered sum instead, so no sum is
forwarded through a maximum or an adder.
At ``done`` the validator also strobes ``set_valid`` with ``set_pass`` = pass on the bank it
checked (see tree_bank for what a pass or a fail does to the flag). cmd_rx
stalls commands during the pass, so no write reaches the bank under it; a
re-check of the active bank runs beside the walker, on its own read port.

A failed re-check of the active bank has the effects of a walker-detected
bank error: the bank's flag falls, so the running RUN starts no further
experiment (see walker), and a PARITY or TABLE_PARITY fail sets the sticky
BE bit of STATUS. The experiment in progress, if any, runs to its verdict.

Every branch of a used non-sync node is checked and counted, also the
branches of responses outside the output alphabet: the bound is
conservative.

READ service. While idle the validator also serves cmd_rx's READ requests
on the same read port: a request (bank, node, y, x) in cycle r is answered
in cycle r+1 with the registered header, branch slot, weight and alphabet
and a parity-error bit for each. A request is only sent while the validator
is idle.

walker
------

State per experiment: the bank (latched at start), the current node, the
headroom (the budget taken at start less the weights applied), the weight
sum, the step count, the timeout counter, the current node's header, the
*checked copies* of the bank's symbol weights and output alphabet with
their parity bits, and the *candidate table*: one candidate per response
value y, prefetched in the node's first cycle.

::

              run_start or repeats left, !swap_pending, active bank validated:
              latch bank, budget, weight and alphabet copies, read node 0, budget check
   IDLE  ------------------------------------------------------+
    ^                                                          |
    |     root unused or x(root) over budget ---> CHECK -------|-----------> VERDICT
    |                                                          v  x_valid      |
    |                                                       WAIT_X --(t = T)-->|
    |              first cycle: prefetch the candidates;       |               |
    |              parity error in the entered node ---------->|-------------->|
    |                                                          |  x taken      |
    |                                                          v               |
    |                                                       WAIT_Y --(t = T)-->|
    |                                                          |  y accepted   |
    |                   CHILD within budget: next x valid      |               |
    |                   in the next cycle  <-------------------+               |
    |                   ILLEGAL_Y / NONE / LEAF / candidate parity error ------>|
    |                   CHILD unused or over budget ---> CHECK ----------------->|
    |       a copy fails parity in any cycle of the experiment --------------->|
    |                                                                          |
    +------------------ verdict taken by res_tx (quiet RUN: see below) --------+

The start decision, the read of node 0 on the active bank, its budget
check and the latch of the weight and alphabet copies all happen in the
IDLE cycle that sees the start, so x is valid in the next cycle. The
walker's main read port addresses node 0 of the active pointer in IDLE and
the current node of its latched bank in every other state: its address
never depends on ``y_data``.

At each node, before presenting x: if sum + w(x) > budget, the experiment
ends with BUDGET at this node and x is not presented; sum = budget is
allowed. A response is accepted only from the cycle after x was taken.
The response is checked against the output alphabet first (ILLEGAL_Y, at a
sync node too), then selects the branch (branch 0 at a sync node). For
CHILD, the child's x is valid in the cycle after the response is accepted.

Successor prefetch. In the first cycle at a node (t = 1 in WAIT_X, the
*entry cycle*) the main port returns the node's branch slots, and for each
response value y the walker's candidate port y reads the header of the node
that slot y names (at a sync node every port reads the node branch 0
names). At the end of the entry cycle candidate y is registered:

=================  ==================================================================
field              meaning
=================  ==================================================================
kind, value, par   branch slot y of the current node as stored (branch 0 at a sync
                   node), with its parity bit
in_range           value < NODES and value > current node (the walker's own guard)
c_used, c_sync,    header of the node ``value`` names, as read on port y, with its
c_sym, c_par       parity bit (meaningful for CHILD only)
over               w(c_sym) > headroom - w(x of the current node), both weights
                   from the checked copy: the child's budget check, made before the
                   current node's symbol is even taken
=================  ==================================================================

The walker makes the ``over`` decision for every symbol from its registers,
beside the bank reads, and candidate y takes the bit of its ``c_sym``: the
entry cycle's serial chain is the main port, the candidate port and a
2^X_W-to-1 select.

The *response-accept cycle* is then: ``y_data``, the alphabet copy's bit y,
a 2^Y_W-to-1 select of candidate y, and the state decision (ILLEGAL_Y;
the selected slot's parity: BANK_ERROR; LEAF: OK; NONE or not ``in_range``: NO_MATCH at the current node; CHILD
with ``c_used`` = 0: CHECK for NO_MATCH; with ``over``: CHECK for BUDGET;
otherwise the child is entered: its header and x come from the candidate).
No bank read, adder or compare follows the select. Candidates are loaded
only in the entry cycle and held until the response: an upset that lands in
a bank entry after it was read does not reach this experiment (a later
experiment or a VALIDATE re-check finds it).

Candidate form. The candidates hold the successor's header only; its
branch slots are read on the main port in the successor's own entry cycle.
Full-entry candidates (each with its successor's 2^Y_W branch slots) would
need 2^Y_W read ports of a whole node entry instead of a header. At the
defaults a header is 5 bits with parity and an entry 37, so the four
header-only ports and candidates cost about a seventh of the full-entry
ones (the multiplexers of a port grow with the bits it returns, 64 entries
deep); the price is one more bank read in series in the entry cycle (main
port, then the candidate ports), which is not the accept cycle. At the
wide set (Y_W = 4) full-entry candidates would be 16 ports of 183 bits.
The measured cell counts are in the README ("What has been run").

The walker does not rely on VALIDATE for its own safety. A CHILD branch
naming a node at or above NODES, an unused node, or a node not above the
current one ends the experiment with NO_MATCH at the current node, as an
unused root ends it with NO_MATCH at node 0. Node indices therefore rise
along every path and an experiment applies at most NODES symbols, whatever
the bank holds.

Parity checks. The walker checks every stored bit an experiment uses, from
its own registers or from a read addressed by them, before the verdict that
depends on it and never after the select of the response-accept cycle:

* Checked copies. The symbol weights and the output alphabet are latched
  with their parity bits at experiment start and used only from these
  copies (budget checks, the weight sum, the alphabet check). Every weight
  and the alphabet are checked in every cycle of the experiment (WAIT_X,
  WAIT_Y, CHECK), so a fault in the table read at start ends the experiment
  with BANK_ERROR at the root in its first cycle, and an upset of a copy
  during the experiment ends it at the node it is at, at the end of that
  cycle. A fault in a symbol no node uses counts too: the table is
  corrupt. In the accept cycle the check comes from registers, beside the
  select, not after it. A copy fault takes precedence over every other
  outcome of its cycle (TIMEOUT, ILLEGAL_Y, the branch): BANK_ERROR at the
  current node. In WAIT_X an untaken x is withdrawn and a taken one counts,
  as for an entered node's fault below; in WAIT_Y a response arriving in
  that cycle is the step's response (it is not stray).
* Entered node. In the entry cycle the walker checks its header (from its
  registers, loaded from the candidate or, for the root, from the start
  read) and every branch slot as the main port returns it. A fault ends
  the experiment with BANK_ERROR at that node at the end of that cycle. If
  x is not taken in that cycle it is withdrawn; if it is taken, it counts
  as applied (steps + 1, weight_sum + its weight) and its response, when it
  comes, is stray.
* Candidate. In the accept cycle the selected candidate's branch slot is
  checked again from the candidate register (its parity is computed from
  registers for every candidate and selected with it), so a candidate that
  differs from the slot it was read from ends the experiment with
  BANK_ERROR at the current node. The response of that cycle is the step's
  response (it is not stray). An illegal response is ILLEGAL_Y before this
  check, as it selects no candidate.
* A node decided on but not entered. An experiment that would end at the
  root or at a child without entering it (unused root or child: NO_MATCH;
  root or child over budget: BUDGET) first spends one CHECK cycle on that
  node's header (from the start read or the candidate) and the copies. A
  fault turns the verdict into BANK_ERROR at that node; otherwise the
  verdict is the one decided. This adds one cycle to those verdicts only. A
  CHILD value at or above NODES, or not above the current node, is judged
  from the candidate's ``in_range`` and ends in NO_MATCH at once, without
  CHECK, whether or not the named node is used.

The walker's other registers (state, counters, the decision bits
``in_range`` and ``over``) are control state, not stored items: parity
covers what is copied from the bank.

A BANK_ERROR clears the validated flag of the walker's bank
(``bank_err``, a one-cycle strobe at the edge the verdict is made, and
``bank_err_evt`` to cmd_rx at the same edge), sets the sticky BE bit of
STATUS and ``fail``, and the RUN starts no further experiment.

RUN bookkeeping. An experiment starts only while the active bank is
validated. At an experiment boundary with repeats left and the active bank
not validated (after a BANK_ERROR, or a failed re-check by VALIDATE), the
repeats are cancelled and the RUN ends as after ABORT. ABORT in the very
cycle a repeat could start wins: that repeat does not start. The cycle of
``run_start`` (or of period_tmr's ``start``) starts the first experiment
or is no boundary: if the first experiment cannot start there (a swap
pending, or the flag lost at that very edge), the RUN's first boundary is
the next cycle, so a RUN that finds the bank not validated is cancelled
one cycle after its start strobe.

``y_ready`` is high out of reset. A response arriving while no experiment
waits for one (idle, holding a verdict, in CHECK, waiting for ``x_ready``,
or in the cycle x is taken) is dropped and counted as stray.

``busy`` is high from the cycle after ``run_start`` until the last word of
the RUN is taken: its last verdict or, for a quiet RUN, its SUMMARY (after
ABORT, the word that ends the running experiment or the RUN). ABORT clears
the repeats not yet started. After a verdict is taken the next repeat
starts at once: its x is valid two cycles after the verdict was taken
(three if a swap was pending and is taken at this boundary).

Quiet RUN. With quiet = 1 the walker keeps every verdict it makes but sends
only those other than OK; it counts the experiments that end in a verdict,
the non-OK ones, and records the first non-OK verdict's status and leaf.
When the RUN ends (all experiments done, ABORT, or repeats cancelled by a
bank error) it sends one SUMMARY word after its last verdict word, and the
RUN ends when the SUMMARY is taken. The SUMMARY is offered in the cycle
after the last verdict word is taken, or, when the RUN ends at a boundary
with no verdict to send (ABORT or a cancellation between experiments), in
the cycle after the boundary. An OK verdict of a quiet RUN is not
held: the next repeat starts in the cycle after it would have been offered,
or, if it was the last, the SUMMARY is offered in the cycle its verdict
would have been, so a one-experiment quiet RUN that ends OK meets the same
latency as a verdict.

``fail`` rises at the edge at which the walker makes a verdict other than
OK (shown or not, BANK_ERROR included; lin_chk's LIN_MISMATCH does not set
it) and falls only at a CLEAR_FAIL strobe, unless a non-OK verdict is made
at the same edge: then it stays high. Reset clears it.

Periodic RUNs. A RUN is *periodic* when it was started by a RUN word with
the periodic bit (``run_start`` with ``run_periodic``) or by period_tmr's
``start``; a periodic RUN is quiet. It sends its SUMMARY only if one of
its verdicts was not OK, or if it is the *last* RUN of the periodic check:
the check is no longer active when the RUN ends (``active`` low), an ABORT
strobe comes in the cycle it ends, or its repeats were cancelled because
the active bank lost its validation. A periodic RUN whose verdicts were
all OK and that is not the last ends without a word. An ABORT while the
check is active and no RUN is in progress makes the walker send one SUMMARY
with every field 0, the end word of the check.

The walker tells period_tmr (``walk_per_if``): ``run_idle``, high in a
cycle in which no RUN is in progress and no word is held, so a ``start``
would begin a RUN now; ``run_end``, a strobe at the edge a RUN ends (its
last word taken, or the boundary at which it ends without a word; also the
all-zero SUMMARY after ABORT), with ``run_failed`` (a verdict of the RUN was
not OK) and ``run_cut`` (the RUN ended before all its experiments, by ABORT
or a cancellation, or it is the all-zero SUMMARY); ``run_failed`` and
``run_cut`` have a meaning only with ``run_end``. A periodic RUN whose last
verdict is OK and that sends no SUMMARY ends in the cycle that verdict
would have been offered in. ``run_end`` never depends on ``start`` in the
same cycle (``start`` depends on ``run_idle``), so the two units form no
loop. ``busy`` is high while a RUN is in progress or the periodic check is
active, and until the check's last word is taken. It is registered: high
in cycle c+1 if a RUN is in progress after the edge ending cycle c, or
``active`` is high in cycle c and period_tmr does not raise ``ends``: its
strobe at a ``run_end`` after which the check is over (``run_cut``, or a
failed RUN with stop on fail; ``active`` falls at that edge). So ``busy``
falls in the cycle after the check's last word is taken, whichever way the
check ends, as after any RUN (a cycle later when an ABORT strobe in that
cycle is what ends the check: ``active`` was high in it and ``ends`` was
not raised).

Trace port. The walker reports to trace_buf (``walk_trace_if``), from
registers, each one a one-cycle strobe: ``exp_start`` in the first cycle of
every experiment (the cycle after its start: the root's entry cycle, or
its CHECK); ``step_valid`` in the cycle after a step closes, with the
node, the symbol and the response (``has_y`` = 0 when the symbol was taken
but the experiment ended before its response was accepted: TIMEOUT, or a
BANK_ERROR made in the cycle the symbol was taken or later in a cycle with no
response; a BANK_ERROR made in the cycle a response is accepted, from the
selected candidate or a copy, keeps that response, ``has_y`` = 1); and ``exp_end`` in the cycle after the
verdict is made, with the verdict's status, leaf, weight sum and steps and
the experiment's index in its RUN (1 for the first). A step closes when its
response is accepted, or when the experiment ends after the step's symbol
was taken. A symbol never taken (TIMEOUT waiting for ``x_ready``, BANK_ERROR
with x withdrawn, BUDGET) makes no step. A quiet RUN reports the same as a
loud one. The last ``step_valid`` of an experiment may share its cycle with
``exp_end``; ``exp_start`` never shares a cycle with the previous
experiment's ``exp_end``.

Timeout
~~~~~~~

One counter t per step. t = 1 in the first cycle ``x_valid`` is high for
the step and counts every cycle of the wait for ``x_ready`` and then for
``y_valid``. The response is in time if it is accepted in a cycle with
t <= TIMEOUT_CYC. If it has not been accepted (or x not taken) by the end of
the cycle with t = TIMEOUT_CYC, the experiment ends with TIMEOUT at that
node; ``x_valid`` falls if x was not taken. A response arriving in a later
cycle is stray.

lin_chk
-------

::

   lin_y --> [ y shift register, M x K_MAX ] --+
                                               +--> XOR rows (L x M*K_MAX masks) --> u'(t-k+1) --+
   lin_u --> [ u delay line,   L x K_MAX ] ------------------------------> u(t-k+1) --> compare --+--> lin_rec

Order k reconstructs ``u(t-k+1)`` from the window ``y(t-k+1) .. y(t)``:
window position d holds ``y(t-k+1+d)``. The record of a sample is computed
in the cycle the sample is taken, from the current ``lin_y`` and the k-1
stored samples, and registered: ``lin_rec_valid`` is high in the next
cycle, once per sample, never stalled.

* ``lin_rec_u`` is the reconstructed input; for an unchecked record its
  value has no meaning.
* A record is *checked* when lin_chk is armed (k >= 1) and the sample is at
  least the k-th taken since the last SET_LIN commit, so its window holds
  only samples of the current configuration. The first k-1 records after a
  commit are unchecked.
* ``lin_rec_mismatch`` = checked and ``u'`` differs from the applied ``u``.
  A fault in ``u(t)`` is flagged k cycles after the sample carrying ``u(t)``
  was taken when samples come every cycle: within the k+1 cycles of the
  target.
* Commit. ``commit`` is a request level from cmd_rx, held with ``commit_k``
  until ``commit_ack``. lin_chk raises ``commit_ack`` (combinational) and
  commits at that edge in the first cycle of the request in which it holds
  no LIN_MISMATCH report (``rep.valid`` low) and the sample of that cycle,
  if any, is not a first mismatch. The first mismatch of every
  configuration therefore always gets its verdict, whatever the
  back-pressure on res: a commit never clears the alarm of a mismatch whose
  report it would otherwise have to drop. A sample taken in the commit
  cycle belongs to the old configuration.
* A first mismatch in a cycle where ``commit`` is already requested is the
  old configuration's: it raises ``lin_alarm`` and queues its verdict as
  usual, and the commit waits until res_tx has taken that verdict.
* The first mismatch after a commit raises ``lin_alarm`` in the cycle its
  record is valid and queues one LIN_MISMATCH verdict; ``lin_alarm`` stays
  high until the next commit. Later mismatches count in the saturating
  mismatch count (6 bits). lin_chk never waits for res_tx: it holds at most
  one pending report; a later mismatch while it is pending is counted.
* Self-test. ``inj_arm`` (LIN_TEST) arms a one-shot injection with its
  bits, replacing one already armed. The injection applies to the next
  *checked* record whose sample is taken after the arming edge, never to an
  unchecked one, so it waits through a flush: that record's ``lin_rec_u`` is
  the reconstructed input with the given bits inverted, and its mismatch is
  computed on that value, so it fires exactly as a real fault would
  (``lin_rec_mismatch``; if it is the first mismatch since the commit,
  ``lin_alarm`` and one LIN_MISMATCH verdict with ``IJ`` = 1; otherwise it is
  counted). The injection is then used up. A commit cancels an armed
  injection; with k = 0 LIN_TEST is refused (NOT_ARMED). A real fault in an
  injected bit of the same record cancels the inversion in that bit.
* Readback. ``ctl_lin_if`` returns, for READ, the staged and committed mask
  of the row cmd_rx names (combinational), the committed k and the armed
  injection's bits and flag.
* Reset disarms lin_chk (k = 0), clears the staged and active rows, the
  windows, the alarm, the count and any armed injection.
* k = 0: every record is unchecked, no alarm.

period_tmr
----------

The periodic in-field check. Registers: the period P (24 bits, SET_PERIOD,
reset value 2^24-1, PERIOD_MIN = 64), ``active``, ``pending`` (a period's
RUN waits to start), ``per_run`` (the RUN in progress is a period's), the
RUN count n and the stop flag, a down-counter, and three saturating 24-bit
counters: periods done, periods failed, overruns.

* Arm: a RUN word with the periodic bit taken in cycle e strobes ``arm``
  (with n and stop) and the walker's ``run_start`` in e+1. The first RUN
  starts at once, like any RUN; at the end of e+1 ``active`` and
  ``per_run`` are set and the counter is loaded with P-1.
* Period start: the cycle in which the counter is 0, every P cycles after
  the arm strobe (start to start); the counter is reloaded with P-1 from
  the period register as it is in that cycle, so a SET_PERIOD takes effect
  from the next period start (one whose strobe falls in a start cycle, from
  the start after). If in that cycle the walker is ``run_idle``, no start is
  ``pending`` and no ABORT strobe is seen, period_tmr drives ``start``
  (with n) in that same cycle and the walker begins the RUN. Otherwise the
  start is an *overrun*: the overrun counter and irq OVERRUN count it and
  ``pending`` is set. At most one start is pending, and each period start
  that finds one pending is an overrun too.
* Pending start: in any cycle with ``pending``, ``run_idle`` and no ABORT,
  ``start`` is driven and ``pending`` clears. RUNs therefore never overlap:
  the delayed RUN begins in the cycle after the previous one ends (after its
  last word is taken, or after the cycle its last OK verdict would have been
  offered in), and the period grid is not moved. A period start in the cycle
  a pending start is driven counts as an overrun and leaves a start pending.
* RUN end (``run_end`` with ``per_run``): periods done + 1; with
  ``run_failed`` periods failed + 1 and irq PERIOD_FAIL. The check ends
  (``active`` and ``pending`` clear) when the RUN was ``run_cut``, or failed
  with the stop flag set.
* ABORT (``abort`` strobe, with the walker's ``run_abort``): ``active`` and
  ``pending`` clear at once. The running RUN, if any, ends after its
  running experiment with its SUMMARY; with none running the walker sends
  the all-zero SUMMARY.
* irq RUN_DONE is raised by period_tmr at every ``run_end`` after which no
  check is active: every RUN outside a periodic check, and the last RUN
  (or the all-zero SUMMARY) of a check.

A period in which every experiment ends OK sends no word. The walker's
``fail`` and irq VERDICT rise with each non-OK verdict as for any RUN.

::

  cycle      | e+1 |      ...      |e+1+P|     ...     |e+1+2P| ... | r-1 |  r  | r+1 |
  arm/start  |‾‾‾‾‾|               |‾‾‾‾‾|             |      |     |     |‾‾‾‾‾|       (start in r: pending)
  walker     | RUN 1 (all OK) |idle| RUN 2 (fails, slow target) ......... | RUN 3
  res        |                     |          verdicts ... SUMMARY        |
  overrun    |                                         |‾‾‾‾‾‾|  at e+1+2P
  PER_FAIL   |                                                      |‾‾‾‾‾|  RUN 2's end: SUMMARY taken in r-1

trace_buf
---------

Two buffers of NODES entries of {node, x, y, has_y}: one *records* the
experiment in progress, the other holds the *kept* trace, with the kept
trace's verdict record {status, leaf, weight sum, steps, index}. The
recording buffer needs no record of its own, as ``exp_end`` brings every
verdict field in the cycle the experiment is kept or dropped. An experiment
never has more than NODES steps. Storage: 2 x NODES x (NODE_W + X_W + Y_W
+ 1) + (3 + VAL_W + SUM_W + STEP_W + RUN_W) flops, 671 at the defaults
and 934 at the wide set; no latch, no RAM.

* ``exp_start`` empties the recording buffer; each ``step_valid`` appends
  one entry to it (the step of an ``exp_end`` cycle first).
* ``exp_end``: the mode in force decides whether the recorded experiment is
  kept: ALL keeps every experiment, LAST_FAIL every non-OK one,
  FIRST_FAIL the first non-OK one after arming (then ``frozen`` is set and
  nothing more is kept until re-armed), OFF none. Keeping swaps the roles
  of the two buffers at that edge (the new kept trace is whole, the old
  one becomes the recording buffer), sets ``kept``, counts ``seq`` and
  raises irq TRACE.
* TRACE_MODE (``mode_wr``): the new mode, and ``kept`` and ``frozen``
  clear (re-arm); at the same edge as an ``exp_end`` the re-arm comes first
  and the new mode judges that experiment.
* READ_EXT reads only the kept trace, combinationally, and cmd_rx registers
  the answer: a READ never sees a trace being recorded, so it never returns
  a torn record. STATE2's ``recording`` says an experiment is being
  recorded (between ``exp_start`` and ``exp_end``).

Reset: mode OFF, nothing kept, not frozen, ``seq`` 0; the entries need no
reset, as nothing reads an entry of a trace not kept or beyond its length.

irq_ctl
-------

Nine sticky status bits, a mask of the same nine bits, and the registered
level output ``irq`` = OR over (status AND mask). An event strobe high in
cycle c sets its bit at the end of c, and ``irq`` is high from cycle c+1 if
the bit is masked in. IRQ_CLEAR's strobe in cycle c clears the bits it
names at the end of c, except a bit whose event is in c: it stays set.
IRQ_MASK replaces the mask at the end of its strobe cycle. Reset clears
status and mask, so ``irq`` is low and every source masked out of reset.

===  ===============  ==============================================================
bit  source           event (one-cycle strobe)
===  ===============  ==============================================================
0    VERDICT          the walker makes a non-OK verdict (the edge ``fail`` is set)
1    BANK_ERROR       the STATUS BE bit is set: a walker BANK_ERROR or a VALIDATE
                      PARITY or TABLE_PARITY fail (each one, also with BE already
                      set)
2    LIN_ALARM        ``lin_alarm`` rises (irq_ctl compares it with its value one
                      cycle earlier)
3    PERIOD_FAIL      a period's RUN ends with a non-OK verdict
4    OVERRUN          a period start is an overrun
5    TRACE            trace_buf keeps a trace (FIRST_FAIL: it freezes)
6    ERROR            cmd_rx rejects a command (the edge its error word is loaded)
7    VALIDATE_DONE    the validator's ``done``, pass or fail
8    RUN_DONE         a RUN ends outside a periodic check, or a periodic check
                      ends (see "period_tmr"); ABORT included
===  ===============  ==============================================================

res_tx
------

Round-robin among cmd_rx (0), walker (1) and lin_chk (2): the grant goes to
the first requesting source after the last one granted. A two-entry buffer
drives ``res_valid`` and ``res_data`` from registers. A source's ``ready`` is
its grant: high when the buffer has room and the arbiter picks it. It depends
on the buffer state and the requests, never on ``res_ready`` in the same
cycle. With ``res_ready`` high res_tx moves one word per cycle; a word
taken in cycle c is valid on res in cycle c+1 at the earliest. Words of one
source keep their order.

After reset the last grant points at lin_chk, so with all three sources
requesting from the first cycle the order on res is cmd_rx, walker,
lin_chk, cmd_rx, and so on; a source that stops requesting is skipped.

Timing
======

Cycle n below is the clock period ending in the n-th rising edge; a
transfer happens in the cycle where valid and ready are both high.

One walker step (target answers one cycle after taking x)::

  cycle      | 0 | 1 | 2 | 3 | 4 | 5 |
  run_start  |___/‾‾‾\_______________|
  x_valid    |_______/‾‾‾\___/‾‾‾\___|
  x_ready    |‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾|
  x_data     |       | x0|   | x1|   |
  y_valid    |___________/‾‾‾\___/‾‾‾|
  y_data     |           | y0|   | y1|
  state      |IDL|IDL|WTX|WTY|WTX|WTY|

Two cycles per step: cycle 2 is node 0's entry cycle, in which its branch
slots and the headers of the nodes they name are read and the candidates
registered, each with its budget decision; the response accepted in cycle 3
selects candidate y0 and registers the child's x for cycle 4, whose entry
cycle prefetches the child's own candidates::

  cycle       |  1  |  2  |  3  |  4  |  5  |
  main port   | n0  | n0  |  -  | n1  |  -  |     node 0 of the active bank, then the current node
  cand ports  |     |c(n0)|     |c(n1)|     |     headers of the nodes the slots name
  candidates  |     |     |loaded     |loaded      registered at the end of each entry cycle
  y select    |     |     | y0  |     | y1  |     y -> candidate y -> state, no bank read

A RUN of L symbols, always-ready peers::

  cycle      | 0 | 1 | 2 | 3 | ... | 2L | 2L+1 | 2L+2 | 2L+3 |
  cmd        |RUN|
  run_start  |   |‾‾‾|
  x_valid    |       |‾‾‾|    ...  |‾‾‾‾|
  y_valid    |           |‾‾‾|  ...      |‾‾‾‾‾‾|
  verdict    |                                  |‾‾‾‾‾‾|             (walker -> res_tx)
  res_valid  |                                         |‾‾‾‾‾‾|

The RUN word is taken in cycle 0 and its verdict is valid on res in cycle
2L+3, within the 2L+4 target, for an experiment that ends at a node it
entered (OK, NO_MATCH by a NONE branch, ILLEGAL_Y). An experiment that
ends at a node it only decided on (BUDGET, or NO_MATCH at an unused child)
spends one CHECK cycle: 2L+4. With L = 0 (BUDGET at the root) the verdict
is valid in cycle 4. A BANK_ERROR found in a node's first cycle is valid
in cycle 2L+2 if that node's x was taken in that cycle (it counts in L),
2L+4 if not. A quiet RUN of one experiment that ends OK offers its SUMMARY
where the verdict would have been: cycle 2L+3.

Parity error in an entered node (here the root; x not taken in its first
cycle)::

  cycle      | 0 | 1 | 2 | 3 | 4 |
  run_start  |___/‾‾‾\___________|
  x_valid    |_______/‾‾‾\_______|      withdrawn at the end of cycle 2
  check      |       | P |              cycle 2: flopped copy, weight and alphabet checked
  verdict    |___________/‾‾‾‾‾‾‾|      BANK_ERROR at node 0, steps 0
  fail       |___________/‾‾‾‾‾‾‾|
  bank_err   |_______/‾‾‾\_______|      flag of the walker's bank cleared at the end of cycle 2

Quiet RUN 3, the second experiment not OK, always-ready peers and res::

  walker     | exp 1 (OK) | exp 2 (NO_MATCH) | VRD | exp 3 (OK) | SUM |
  walk->res  |            |                  |‾‾‾‾‾|            |‾‾‾‾‾|
                                               verdict 2         SUMMARY completed=3 non_ok=1
                                                                 fstat=NO_MATCH fleaf=node

ABORT in the cycle a repeat could start (verdict taken in cycle v)::

  cycle      |  v  | v+1 | v+2 |
  verdict    |‾‾‾‾‾|                 taken by res_tx in v
  run_abort  |     |‾‾‾‾‾|           strobe in v+1, the cycle the next repeat would start
  walker     | VRD | IDL | IDL |     no repeat starts; busy falls at the end of v+1

SET_LIN waiting for an untaken LIN_MISMATCH report (SET_LIN taken in cycle
e, res stalled)::

  cycle       |  e  | e+1 | ... | d-1 |  d  | d+1 |
  cmd         | SET |
  commit      |     |‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾|
  lin rep     |‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾|           old configuration's verdict, taken in d-1
  commit_ack  |_____________________/‾‾‾‾‾|     commit at the end of d
  cmd_ready   |‾‾‾‾‾\_____________________/‾‾‾‾‾

LIN_TEST during a flush (k = 3, LIN_TEST strobe in the commit's next
cycle): the injection skips the k-1 = 2 unchecked records and applies to
the first checked one::

  sample      | n0  | n1  | n2  | n3  |
  checked     |  0  |  0  |  1  |  1  |
  inverted    |     |     | yes |     |      lin_rec_mismatch on n2's record, IJ = 1

SWAP waiting for the experiment boundary, SWAP taken in the cycle the last
response is accepted::

  cycle        |  r  | r+1 | r+2 | r+3 | r+4 | r+5 |
  y accepted   |‾‾‾‾‾|                                (last response of the experiment)
  cmd          |SWAP |
  swap_req     |     |‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾|
  walker       | WTY | VRD | IDL | IDL | WTX |       (verdict taken in r+1)
  walker_idle  |___________/‾‾‾‾‾\_____|
  swap_ack     |___________/‾‾‾‾‾\_____|            (pointer flips at the end of r+2)
  cmd_ready    |‾‾‾‾‾\_____________/‾‾‾‾‾‾‾‾‾‾‾|

The experiment that was running reads only the old bank to its verdict. The
next repeat, if any, starts in cycle r+3 on the new bank (its x is valid in
cycle r+4).

Timeout boundary (x taken at t = 1, TIMEOUT_CYC = T)::

  t            |  1  |  2  | ... | T-1 |  T  | T+1 |
  x_valid      |‾‾‾‾‾\_________________________
  y_valid (a)  |_____________________________/‾‾‾‾‾\      response at t = T: in time
  y_valid (b)  |_____________________________________/‾‾‾‾‾\   response at t = T+1: TIMEOUT
  verdict (b)  |                                   |‾‾‾‾‾     TIMEOUT registered at the end of t = T

In case (b) the late response is stray.

lin_chk flush, k = 2, samples every cycle, SET_LIN commit strobe in cycle
c::

  cycle          |  c  | c+1 | c+2 | c+3 | c+4 |
  commit         |‾‾‾‾‾|
  sample         |  s0 |  n0 |  n1 |  n2 |  n3 |      n0 = first sample of the new configuration
  lin_rec_valid  |‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾|
  record of      | s-1 |  s0 |  n0 |  n1 |  n2 |
  checked        |  ?  |  ?  |_____/‾‾‾‾‾‾‾‾‾‾‾|      n0 unchecked (k-1 = 1 record), n1 first checked

The record of n1 reconstructs u(n0) from y(n0), y(n1): a fault in u(n0)
shows on ``lin_rec_mismatch`` in cycle c+3, k = 2 cycles after n0 was
taken, within k+1.

Failure trace of one step, response accepted in cycle r (always-ready
target)::

  cycle        |  r  | r+1 | r+2 |
  y accepted   |‾‾‾‾‾|
  step_valid   |     |‾‾‾‾‾|           {node, x, y} from the walker's registers
  entry written|           |           at the end of r+1, in the recording buffer

Interrupt: event, clear and mask (bit b masked in)::

  cycle        |  c  | c+1 | c+2 | c+3 | c+4 |
  event b      |‾‾‾‾‾|           |‾‾‾‾‾|
  clear b      |                 |‾‾‾‾‾|           same edge as a new event: stays set
  status b     |     |‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
  irq          |     |‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾

ABORT between two periods of a periodic check (ABORT word taken in cycle
a-1)::

  cycle        |  a  | a+1 | a+2 |
  run_abort    |‾‾‾‾‾|                 also period_tmr's abort
  active       |‾‾‾‾‾\___________
  walker       | IDL | SUM | IDL |     all-zero SUMMARY, taken in a+1
  run_end      |     |‾‾‾‾‾|           irq RUN_DONE
  busy         |‾‾‾‾‾‾‾‾‾‾‾‾‾\_____

Clock and constraints
=====================

The block is timed at 100 MHz (10 ns) at the slow corner (ss, 100 C,
1.60 V) and the fast corner (ff, -40 C, 1.95 V) of sky130hd; 50 MHz is the
floor. ``syn/twig_seq.sdc`` is a production constraint set:

==========================  ==================  ==========================================
constraint                  value               why
==========================  ==================  ==========================================
clock                       10 ns (20 ns by     the release target; the floor is checked
                            CLOCK_PERIOD_NS)    by the same file
setup / hold uncertainty    3 % of the period,  jitter and on-chip variation the flow's
                            0.1 ns              corner analysis does not model
clock transition            0.15 ns             edge rate before the clock tree exists
input delay, latest         20 % of the period  the SoC's share of each I/O cycle (setup)
input delay, earliest       0 ns                an SoC flop may change an input as soon
                                                as its clock edge arrives (hold)
output delay, setup         20 % of the period  the SoC's share of each I/O cycle
output delay, hold          0 ns                each output may feed an SoC flop
                                                directly; its hold time is within the
                                                hold uncertainty
virtual I/O clock           source latency      the SoC's flops hang on a tree as deep as
                            early 0.7 ns,       ours, whose insertion is 1.88 to 2.06 ns
                            late 2.1 ns         at the slow corner and 0.77 to 0.84 ns at
                                                the fast one: no I/O path gains the
                                                on-chip tree's delay as credit at either
                                                corner
driving cell, load          sky130_fd_sc_hd     an SoC buffer drives each input; about
                            buf_2; 0.02 pF      four gate inputs and wire on each output
==========================  ==================  ==========================================

The virtual clock's early latency times the launch of an input and the
capture of an output for hold, and the capture of an output for setup; its
late latency times the launch of an input for setup and the capture of an
output for hold. Both corners are analysed with the whole span, so the
figures hold wherever the SoC's tree lies between them, and the on-chip
tree lies inside it at both corners (``make pnr_report`` prints its range
and fails on an I/O path that meets timing only by a credit from outside
the span). The tree figures were read (OpenSTA's report_clock_latency) after
clock-tree synthesis of a 50 MHz layout of the 2.0 RTL. The flow repairs
hold at both corners against these minimum figures (``syn/config.mk``,
HOLD_SLACK_MARGIN 0.05 ns).

No timing exception is set. Every path over the clock is pipelined in the
RTL, never relaxed: in 2.0 the walker's response-accept path lost its bank
read (successor prefetch), the validator's maximum and budget compare got
their own stages (VALIDATE two cycles longer), and cmd_rx's payload registers no longer wait
for the command checks.

Invariants
==========

The bound checkers (one per unit, in ``tb/chk``) assert, with the tool's
limits on SVA in mind:

* valid/ready on every stream: valid held until taken, data stable while
  held (x stream: except the withdrawal at TIMEOUT or BANK_ERROR);
* no write ever changes the active bank; tree_bank's refusal path is never
  exercised by cmd_rx;
* the active pointer changes only at an edge where the walker is idle and
  not starting;
* the walker's bank is constant from experiment start to verdict and equals
  the active pointer throughout;
* exactly one verdict per started experiment; a response is accepted only
  after x was taken; the step count never exceeds NODES;
* validator: exactly one ``done`` per ``start``;
* lin_chk: exactly one record per sample; no record checked within k-1
  samples of a commit; lin_alarm falls only at a commit;
* tree_bank: a pass sets only the shadow bank's flag; no write lands in the
  cycle of a swap; every write stores good parity;
* walker: a parity fault in an entered node's header or branch slots ends
  the experiment in BANK_ERROR at the end of the node's first cycle, a
  fault of a weight or alphabet copy at the end of the cycle it is seen in;
  every candidate register equals, field by field, what the bank held at
  the entry cycle it was loaded in, unless the candidate or its source was
  upset, and a selected candidate whose slot fails parity ends in
  BANK_ERROR; the response-accept decision never depends on a bank read; no experiment starts on a bank that is not validated; ``fail`` falls
  only at a CLEAR_FAIL strobe; a quiet RUN sends no OK verdict and exactly
  one SUMMARY, as its last word; the node index only rises within an
  experiment; a RUN of n that is not periodic and that no ABORT and no loss
  of the active bank's validation cut short offers n verdict words, or if
  quiet a SUMMARY that counts n completed;
* lin_chk: no commit while a report is held; an armed injection never
  applies to an unchecked record and is used at most once;
* period_tmr: a ``start`` only while the walker is ``run_idle``; RUNs never
  overlap; every period start either starts a RUN or counts an overrun;
* trace_buf: a kept trace changes only at an ``exp_end`` or a re-arm; its
  length equals its verdict's steps;
* irq_ctl: a status bit falls only at a clear strobe naming it with no
  event in that cycle; ``irq`` equals OR(status AND mask) of the previous
  edge;
* legal state encodings in every unit.

SymbiYosys proves the key control properties (``make formal``, one job per
``formal/<job>.sby``; each formal checker in ``formal/`` states its
properties as one-expression assertions, and each has a concurrent SVA
twin in the bound checkers of ``tb/chk``, run in every simulation):

===========  =================================================================
job          properties
===========  =================================================================
tree_bank    bank isolation at the bank: at no edge does the bank active
             before or after it change, whatever is sent on the write port;
             the pointer moves only at an edge where the walker is idle and
             not starting
candidates   each walker candidate register equals the bank entry it was read
             from (slot and named header) until its node's response, or the
             difference is an upset that the selected candidate's parity
             check turns into BANK_ERROR (walker with tree_bank, deposits
             modelled as free inputs)
walker       the bank latched at an experiment's start is the active pointer
             and the one read until the walker is idle again; an experiment
             leaves its running states only into its verdict; the node index
             only rises; every experiment ends within NODES*(TIMEOUT_CYC+2)
             cycles whatever the bank holds and the peers do, and a RUN of n
             not cut short offers n verdicts (or a SUMMARY counting n)
twig_seq     across units: while an experiment runs, the walker's read bank
             is the active pointer; cmd_rx never sends a write naming the
             active bank
cmd_rx       no command gives two words; a word is never held when a command
             is taken; VALIDATE, STATUS, READ and unknown opcodes answer
             before the next command; a rejected command has no other effect
             and its error word names its opcode
lin_chk      one record per sample; after a commit of order k exactly the
             first k-1 records are unchecked; no commit while a report is
             held
res_tx       per source, words leave res in the order taken, none lost, none
             duplicated
===========  =================================================================

The walker's bound and RUN-of-n properties are proved at reduced
parameters (NODES=4, TIMEOUT_CYC=4, RUN_W=2), the others at the defaults;
the README gives the engines and the reason.
