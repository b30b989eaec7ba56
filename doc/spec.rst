=====================================
twig-seq: experiment sequencer
=====================================

:Version: 1.0 (release hardware: readback, bank parity, fail output and quiet RUN, lin_chk
          self-test)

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

One clock ``clk`` (50 MHz on sky130hd), one synchronous active-low reset
``rst_n`` already synchronized by the SoC. No clock-domain crossing.

Block diagram
=============

::

                 +---------------------------------------------------------------+
   cmd --------->|  cmd_rx  --ctl_bank_if------------>  tree_bank                 |
                 |   |  |  \                            ^  ^     |               |
                 |   |  |   `--ctl_val_if--> validator -+  |     | walk_bank_if  |
                 |   |  |                  (val_bank_if)   |     v               |
                 |   |  `--ctl_walk_if-----------------> walker <====> x / y  ---|--> x, <-- y
                 |   `-----ctl_lin_if--> lin_chk <--------------------- lin tap --|<-- lin_*
                 |   |                      |  \                                  |--> lin_rec_*, lin_alarm
                 |   | word_stream_if       |   `-- word_stream_if                |
                 |   v                      v                                     |
                 |  res_tx <--------------- word_stream_if (walker verdicts)      |
                 +---|-----------------------------------------------------------+
                     v
                    res

======================  =============  ===========  ===========================================
interface               from           to           carries
======================  =============  ===========  ===========================================
``ctl_bank_if``         cmd_rx         tree_bank    shadow writes, CLEAR, swap request/ack,
                                                    active pointer, validated flags
``walk_bank_if``        walker         tree_bank    read port on the walker's bank (with parity
                                                    bits), swap pending, walker idle, active
                                                    bank validated, bank-error strobe
``val_bank_if``         validator      tree_bank    bank-selectable read port (with parity
                                                    bits), validated-flag write on the bank read
``ctl_val_if``          cmd_rx         validator    start with bank operand and budget, done
                                                    with result; READ requests and their data
``ctl_walk_if``         cmd_rx         walker       RUN (count, quiet), ABORT, budget, fail
                                                    clear; busy, state, repeats, stray count,
                                                    fail, bank-error event
``ctl_lin_if``          cmd_rx         lin_chk      row staging, commit request with k and its
                                                    acknowledge, self-test arm; armed, alarm,
                                                    mismatch count, readback of rows, k and
                                                    the armed injection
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
``clk``                in   1           clock, 50 MHz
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
=====================  ===  ==========  ==============================================

Every output comes from a register. No path runs combinationally from an
input port to an output port. After reset: ``cmd_ready`` high, ``res_valid``,
``x_valid``, ``lin_rec_valid``, ``lin_alarm``, ``busy`` and ``fail`` low,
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
RUN          0xB       quiet [12], n [7:0]                                          n = 0, n >= 2^RUN_W
ABORT        0xC       none
STATUS       0xD       none
READ         0xE       bank [27], row [26:24], item [23:21], node [20:16],          per item: node >= NODES, y >= 2^Y_W, x >= 2^X_W, row >= L (only the fields the item uses)
                       y [15:12], x [11:8]
CLEAR_FAIL   0xF, 0x0  sub-opcode [27:24] = 0
LIN_TEST     0xF, 0x1  sub-opcode [27:24] = 1, bits [7:0]                           bits = 0, a set bit at or above L
(unknown)    0xF, 0x2  sub-opcode [27:24] = 2..15                                   UNKNOWN_OP error
             .. 0xF
===========  ========  ===========================================================  ==================================================================================

Opcode 0xF is a page of sub-commands selected by ``[27:24]``; only sub-opcodes
0 and 1 are defined, the others are unknown opcodes.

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
=============  ==============================================================================

Command flow
------------

cmd_rx takes at most one word per cycle. ``cmd_ready`` is registered. It is
low while a taken command is still in progress:

* a command that produces a word (error, VALIDATE report, STATUS report,
  READ report) holds ``cmd_ready`` low until res_tx has taken the word;
* VALIDATE holds it low until the validator has answered and its report is
  taken;
* SWAP holds it low until the pointer has flipped (``swap_ack``);
* SET_LIN holds it low until lin_chk has committed (``commit_ack``), which
  waits while lin_chk holds an untaken LIN_MISMATCH report (see "lin_chk").

All other commands (writes, SET_WEIGHT, SET_YALPHA, SET_BUDGET,
SET_LIN_ROW, RUN, ABORT, NOP, CLEAR_FAIL, LIN_TEST) leave ``cmd_ready``
high, so a stream of them runs at one word per cycle. Nothing is reordered.

Because READ, VALIDATE and SWAP each hold the command stream until they are
done, a READ or a VALIDATE is always wholly before or wholly after a swap:
neither can be in progress in the cycle a swap is taken. The bank a
VALIDATE checks (shadow or active) is resolved from the pointer in the
cycle the validator starts, and READ names its bank absolutely.

cmd_rx acts on the units through registered one-cycle strobes: a command
word taken in cycle e drives its strobe (``wr_valid``, ``run_start``,
``run_abort``, ``row_wr``, ``start``, ``fail_clr``, ``inj_arm``, and the READ
request) in cycle e+1, and the unit acts at the end of cycle e+1. SET_LIN
raises the level ``commit`` from cycle e+1 until ``commit_ack``; with no
report held by lin_chk and no first mismatch in cycle e+1 the commit takes
effect at the end of cycle e+1: lin samples taken up to cycle e+1 belong to
the old configuration, the first sample of the new one is taken in cycle
e+2 or later, and ``cmd_ready`` is high again in cycle e+2.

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

=======  ============  ===============================  ======================
[31:30]  type          kind field                       sources
=======  ============  ===============================  ======================
0        verdict       status ``[29:27]``               walker, lin_chk
1        error         reason ``[27:24]``               cmd_rx
2        report        report kind ``[29:27]``          cmd_rx (VALIDATE, READ)
3        STATUS        none                             cmd_rx
=======  ============  ===============================  ======================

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
1       UNKNOWN_OP         sub-opcode 2..15 of opcode 0xF
2       RANGE              a field outside its range (table above)
3       ACTIVE_BANK        CLEAR, SET_WEIGHT, SET_YALPHA, WR_NODE or
                           WR_BRANCH naming the active bank
4       NOT_VALIDATED      SWAP while the shadow bank is not validated
5       BUSY               RUN while a RUN is in progress
6       NO_TREE            RUN while the active bank is not validated
7       NOT_ARMED          LIN_TEST while lin_chk is disarmed (k = 0)
======  =================  ==============================================

Checks are made in this order and the first that fails names the reason:
UNKNOWN_OP, RANGE, then the state checks (ACTIVE_BANK; NOT_VALIDATED;
BUSY before NO_TREE; NOT_ARMED).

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
the output alphabet.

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
pass. ``done`` follows within NODES+2 cycles of ``start``. At ``done`` the
validator also strobes ``set_valid`` with ``set_pass`` = pass on the bank it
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
weight sum, the step count, the timeout counter, and the flopped copy of
the current node's entry (header, all branch slots and their parity bits).

::

              run_start or repeats left, !swap_pending, active bank validated:
              latch bank and budget, read node 0, budget check
   IDLE  ------------------------------------------------------+
    ^                                                          |
    |     root unused or x(root) over budget ---> CHECK -------|-----------> VERDICT
    |                                                          v  x_valid      |
    |                                                       WAIT_X --(t = T)-->|
    |                       parity error in the entered node ---(first cycle)->|
    |                                                          |  x taken      |
    |                                                          v               |
    |                                                       WAIT_Y --(t = T)-->|
    |                                                          |  y accepted   |
    |                   CHILD within budget: next x valid      |               |
    |                   in the next cycle  <-------------------+               |
    |                   ILLEGAL_Y / NONE / LEAF -------------------------------->|
    |                   CHILD unused or over budget ---> CHECK ----------------->|
    |                                                                          |
    +------------------ verdict taken by res_tx (quiet RUN: see below) --------+

The start decision, the read of node 0 on the active bank and its budget
check all happen in the IDLE cycle that sees the start, so x is valid in
the next cycle. The walker's read port addresses the active pointer in
IDLE and its latched bank in every other state.

At each node, before presenting x: if sum + w(x) > budget, the experiment
ends with BUDGET at this node and x is not presented; sum = budget is
allowed. A response is accepted only from the cycle after x was taken.
The response is checked against the output alphabet first (ILLEGAL_Y, at a
sync node too), then selects the branch (branch 0 at a sync node). For
CHILD, the child's lookup, weight and budget check happen in the cycle the
response is accepted, and the child's x is valid in the next cycle.

The walker does not rely on VALIDATE for its own safety. A CHILD branch
naming a node at or above NODES, an unused node, or a node not above the
current one ends the experiment with NO_MATCH at the current node, as an
unused root ends it with NO_MATCH at node 0. Node indices therefore rise
along every path and an experiment applies at most NODES symbols, whatever
the bank holds.

Parity checks. The walker checks every stored bit an experiment uses
before the verdict that depends on it, and never in the cycle a response is
accepted, so the checks add nothing to the response-accept path:

* Entered node. In the first cycle after a node is entered (the first cycle
  its x is valid) the walker checks, from registers, the node's header and
  every branch slot of its flopped copy, the stored weight of its symbol
  and the output alphabet. A fault ends the experiment with BANK_ERROR at
  that node at the end of that cycle. If x is not taken in that cycle it is
  withdrawn; if it is taken, it counts as applied (steps + 1, weight_sum +
  the stored weight) and its response, when it comes, is stray.
* A node decided on but not entered. An experiment that would end at the
  root or at a child without entering it (unused root or child: NO_MATCH;
  root or child over budget: BUDGET) first spends one CHECK cycle on that
  node's header and, for BUDGET, the weight compared. A fault turns the
  verdict into BANK_ERROR at that node; otherwise the verdict is the one
  decided. This adds one cycle to those verdicts only. A CHILD value at or
  above NODES, or not above the current node, is judged from the current
  node's own (already checked) copy and ends in NO_MATCH at once, without
  CHECK, whether or not the named node is used.

A BANK_ERROR clears the validated flag of the walker's bank
(``bank_err``, a one-cycle strobe at the edge the verdict is made, and
``bank_err_evt`` to cmd_rx at the same edge), sets the sticky BE bit of
STATUS and ``fail``, and the RUN starts no further experiment.

RUN bookkeeping. An experiment starts only while the active bank is
validated. At an experiment boundary with repeats left and the active bank
not validated (after a BANK_ERROR, or a failed re-check by VALIDATE), the
repeats are cancelled and the RUN ends as after ABORT. ABORT in the very
cycle a repeat could start wins: that repeat does not start.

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

Two cycles per step: the response accepted in cycle 3 selects the branch,
looks up the child, checks the budget and registers the child's x for
cycle 4.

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
* walker: a parity fault in an entered node's copy, its weight or the
  alphabet ends the experiment in BANK_ERROR at the end of the node's first
  cycle; no experiment starts on a bank that is not validated; ``fail`` falls
  only at a CLEAR_FAIL strobe; a quiet RUN sends no OK verdict and exactly
  one SUMMARY, as its last word;
* lin_chk: no commit while a report is held; an armed injection never
  applies to an unchecked record and is used at most once;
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
