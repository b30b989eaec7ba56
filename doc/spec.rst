=====================================
twig-seq: experiment sequencer
=====================================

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
``walk_bank_if``        walker         tree_bank    read port on the walker's bank, swap pending,
                                                    walker idle
``val_bank_if``         validator      tree_bank    read port on the shadow bank, validated-flag
                                                    write
``ctl_val_if``          cmd_rx         validator    start with budget, done with result
``ctl_walk_if``         cmd_rx         walker       RUN, ABORT, budget; busy, state, repeats,
                                                    stray count
``ctl_lin_if``          cmd_rx         lin_chk      row staging, commit with k; armed, alarm,
                                                    mismatch count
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
=====================  ===  ==========  ==============================================

Every output comes from a register. No path runs combinationally from an
input port to an output port. After reset: ``cmd_ready`` high, ``res_valid``,
``x_valid``, ``lin_rec_valid``, ``lin_alarm`` and ``busy`` low, ``y_ready``
high from the first cycle after reset.

The x stream is valid/ready with one exception: when an experiment times
out while waiting for ``x_ready``, the walker withdraws ``x_valid`` (the
target is considered hung). This is the only case where a valid falls
without a transfer.

Storage
=======

Each bank (A and B) holds:

=================  ======================  =========================================
item               size                    reset / CLEAR
=================  ======================  =========================================
node used flag     NODES x 1               cleared
node symbol x      NODES x X_W             not reset (unused nodes are never read)
node sync flag     NODES x 1               not reset
branch kind        NODES x 2^Y_W x 2       not reset (set to NONE by WR_NODE)
branch value       NODES x 2^Y_W x VAL_W   not reset
symbol weights     2^X_W x W_W             cleared (no symbol in the alphabet)
output alphabet    2^Y_W x 1               cleared (no legal response)
validated flag     1                       cleared
=================  ======================  =========================================

The active pointer names the bank the walker runs; the other bank is the
shadow. Reset points at bank A and clears both banks as CLEAR does. Every
write to a bank and CLEAR clear that bank's validated flag. The flag travels
with its bank, so a second SWAP rolls back to the previous tree.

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
VALIDATE     0x9       none
SWAP         0xA       none
RUN          0xB       n [7:0]                                                      n = 0, n >= 2^RUN_W
ABORT        0xC       none
STATUS       0xD       none
(unknown)    0xE, 0xF                                                               UNKNOWN_OP error
===========  ========  ===========================================================  ==================================================================================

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
VALIDATE       checks the shadow bank; one VALIDATE report word, pass or fail
SWAP           makes the shadow bank active at the next experiment boundary
RUN            n experiments back to back on the active bank, one verdict each
ABORT          cancels the repeats of the current RUN not yet started; no effect when idle
STATUS         one STATUS report word, showing every earlier command's effect
=============  ==============================================================================

Command flow
------------

cmd_rx takes at most one word per cycle. ``cmd_ready`` is registered. It is
low while a taken command is still in progress:

* a command that produces a word (error, VALIDATE report, STATUS report)
  holds ``cmd_ready`` low until res_tx has taken the word;
* VALIDATE holds it low until the validator has answered and its report is
  taken;
* SWAP holds it low until the pointer has flipped (``swap_ack``).

All other commands (writes, SET_*, RUN, ABORT, NOP) leave ``cmd_ready``
high, so a stream of them runs at one word per cycle. Nothing is reordered.

cmd_rx acts on the units through registered one-cycle strobes: a command
word taken in cycle e drives its strobe (``wr_valid``, ``run_start``,
``run_abort``, ``row_wr``, ``commit``, ``start``) in cycle e+1, and the unit
acts at the end of cycle e+1. A SET_LIN word taken in cycle e therefore
commits at the end of cycle e+1: lin samples taken up to cycle e+1 belong to
the old configuration, the first sample of the new one is taken in cycle
e+2 or later.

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
14     ``90000000``  VALIDATE, answered ``A0000003`` (pass, heaviest path 3)
15     ``A0000000``  SWAP
16     ``B0000010``  RUN 16
=====  ============  ====================================================

Branches 2 and 3 of node 0 are NONE after WR_NODE, so ``br={2:NONE,
3:NONE}`` needs no word. The heaviest path is node 0 (x=1, weight 2) then
node 3 (x=0, weight 1): 3, within the budget 40.

Result words
============

``[31:30]`` is the result type: 0 verdict, 1 error, 2 VALIDATE report,
3 STATUS report.

Verdict (walker)::

   31 30 29  27 26      19 18          6 5     0
  +-----+------+----------+-------------+-------+
  | 00  |status|   leaf   |  weight_sum |  steps|
  +-----+------+----------+-------------+-------+

``leaf`` is the label for OK and the node where the experiment ended for
every other status. ``weight_sum`` and ``steps`` count the symbols actually
applied (taken by the target).

LIN_MISMATCH verdict (lin_chk)::

   31 30 29  27 26                     8 7      0
  +-----+------+------------------------+--------+
  | 00  | 101  |        sample          |  bits  |
  +-----+------+------------------------+--------+

``sample`` is the index of the sample carrying the mismatching input,
counted from 0 at the first sample after the SET_LIN that armed the
checker, saturating at 2^19-1. ``bits`` is the applied input XOR the
reconstructed input, ``[L-1:0]``, upper bits 0.

Error word (cmd_rx)::

   31 30 29 28 27  24 23  20 19                 0
  +-----+-----+------+------+--------------------+
  | 01  | 00  |reason|opcode|         0          |
  +-----+-----+------+------+--------------------+

VALIDATE report (cmd_rx)::

   31 30 29 28 27  24 23     16 15 13 12          0
  +-----+--+--+------+---------+-----+-------------+
  | 10  |P |0 |reason|  node   |  0  |   weight    |
  +-----+--+--+------+---------+-----+-------------+

``P`` is 1 on a pass. On a pass reason and node are 0 and weight is the
heaviest root-to-leaf path weight. On a fail, node is the first faulty node
found and weight is the heaviest path weight for OVER_BUDGET, 0 otherwise.

STATUS report (cmd_rx)::

   31 30 29 28 27 26 25 24      17 16 15 14     8 7       0
  +-----+--+--+--+-----+----------+--+--+--------+---------+
  | 11  |AB|VA|VB| ws  | repeats  |LA|AL| lincnt |  stray  |
  +-----+--+--+--+-----+----------+--+--+--------+---------+

=========  ================================================================
field      meaning
=========  ================================================================
AB         active bank (0 = A)
VA, VB     validated flags of banks A and B
ws         walker state: 0 idle, 1 running, 2 holding a verdict
repeats    experiments of the current RUN not yet started
LA         lin_chk armed (k > 0)
AL         lin_alarm
lincnt     mismatches after the reported one since the last SET_LIN,
           saturating at 127
stray      responses dropped because no experiment waited for them,
           saturating at 255; cleared by reset only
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
======  ==============  ============================================

======  =================  ==============================================
reason  error              command
======  =================  ==============================================
1       UNKNOWN_OP         opcode 0xE or 0xF
2       RANGE              a field outside its range (table above)
3       ACTIVE_BANK        CLEAR, SET_WEIGHT, SET_YALPHA, WR_NODE or
                           WR_BRANCH naming the active bank
4       NOT_VALIDATED      SWAP while the shadow bank is not validated
5       BUSY               RUN while a RUN is in progress
6       NO_TREE            RUN while the active bank is not validated
======  =================  ==============================================

Checks are made in this order and the first that fails names the reason:
UNKNOWN_OP, RANGE, then the state checks (ACTIVE_BANK; NOT_VALIDATED;
BUSY before NO_TREE).

======  =================  ==============================================
reason  VALIDATE fail      node reported
======  =================  ==============================================
1       BAD_SYMBOL         a used node whose symbol has weight 0
2       BAD_CHILD          a used node with a CHILD branch naming an
                           unused node or a node index not above its own
3       NO_ROOT            node 0 is not used (node = 0)
4       OVER_BUDGET        heaviest path above the budget (node = 0)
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
tree fault found by VALIDATE             fail report, flag cleared            not affected
response outside the output alphabet     verdict ILLEGAL_Y                    back to idle
NONE branch selected                     verdict NO_MATCH                     back to idle
no x_ready or no response in time        verdict TIMEOUT                      back to idle
next symbol over the budget              verdict BUDGET, symbol not applied   back to idle
response with no experiment waiting      dropped, stray count + 1             not affected
lin_chk mismatch (first after arming)    LIN_MISMATCH verdict, lin_alarm      not affected
=======================================  ===================================  ================

Every rejected command gives exactly one error word and has no other
effect. "Back to idle" means: the verdict waits in the walker until res_tx
takes it, then the walker is idle at the root, or starts the next repeat.

Units
=====

tree_bank
---------

Two flop banks and the active pointer. One write port (``ctl_bank_if``):
``wr_valid`` is a one-cycle strobe and the write happens at that edge.
tree_bank itself refuses a write or CLEAR naming the active bank (it does
nothing), whatever cmd_rx checked. Two combinational read ports: the
walker's on ``rd_bank`` (the bank the walker latched), the validator's on
the shadow bank. Both return the node entry, the symbol weights and (walker
only) the output alphabet.

Swap: cmd_rx holds ``swap_req`` until ``swap_ack``. tree_bank raises
``swap_ack`` (combinational) and flips the pointer at the same edge in a
cycle where ``swap_req`` and ``walker_idle`` are both high. It passes
``swap_req`` to the walker as ``swap_pending``; the walker does not start an
experiment in a cycle where ``swap_pending`` is high, so the flip and the
walker's latch of the pointer never fall in the same cycle.

``val_bank_if.set_valid`` writes ``set_pass`` into the shadow bank's
validated flag.

validator
---------

On ``start`` it walks the shadow bank from node NODES-1 down to node 0,
one node per cycle. For each used node n:

* BAD_SYMBOL if the weight of x(n) is 0;
* BAD_CHILD if a CHILD branch names a node c that is unused or has c <= n
  (at a sync node only branch 0 is checked);
* h(n) = w(x(n)) + max over branches of h(c) for CHILD, 0 for LEAF and
  NONE (at a sync node branch 0 only). h is kept in SUM_W bits; it cannot
  overflow, as a path has at most NODES nodes.

Then node 0 must be used (NO_ROOT) and h(0) must not exceed the budget
(OVER_BUDGET). The first fault found, in the order of the pass, ends the
pass. ``done`` follows within NODES+2 cycles of ``start``. At ``done`` the
validator also strobes ``set_valid`` with ``set_pass`` = pass. cmd_rx stalls
commands during the pass, so the bank cannot change under it.

Every branch of a used non-sync node is checked and counted, also the
branches of responses outside the output alphabet: the bound is
conservative.

walker
------

State per experiment: the bank (latched at start), the current node, the
weight sum, the step count, the timeout counter.

::

              run_start or repeats left, and !swap_pending:
              latch bank and budget, read node 0, budget check
   IDLE  ------------------------------------------------------+
    ^                                                          |
    |                      x(node) over budget ----------------|-----------> VERDICT
    |                                                          v  x_valid      |
    |                                                       WAIT_X --(t = T)-->|
    |                                                          |  x taken      |
    |                                                          v               |
    |                                                       WAIT_Y --(t = T)-->|
    |                                                          |  y accepted   |
    |                   CHILD within budget: next x valid      |               |
    |                   in the next cycle  <-------------------+               |
    |                   ILLEGAL_Y / NONE / LEAF / CHILD over budget ---------->|
    |                                                                          |
    +--------------------------- verdict taken by res_tx ----------------------+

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

``y_ready`` is high out of reset. A response arriving while no experiment
waits for one (idle, holding a verdict, waiting for ``x_ready``, or in the
cycle x is taken) is dropped and counted as stray.

``busy`` is high from the cycle after ``run_start`` until the last verdict of
the RUN is taken (or, after ABORT, the verdict of the running experiment).
ABORT clears the repeats not yet started. After a verdict is taken the next
repeat starts at once: its x is valid two cycles after the verdict was taken
(three if a swap was pending and is taken at this boundary).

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
* The commit strobe takes effect at its edge; a sample taken in the same
  cycle still belongs to the old configuration. If that sample is the old
  configuration's first mismatch, its LIN_MISMATCH verdict is still queued,
  but the commit clears ``lin_alarm`` and the count, so the alarm stays low.
* The first mismatch after a commit raises ``lin_alarm`` in the cycle its
  record is valid and queues one LIN_MISMATCH verdict; ``lin_alarm`` stays
  high until the next commit. Later mismatches count in the saturating
  mismatch count. lin_chk never waits for res_tx: it holds at most one
  pending report; a report still pending at a new first mismatch is kept and
  the new mismatch is counted.
* Reset disarms lin_chk (k = 0), clears the staged and active rows, the
  windows, the alarm and the count.
* k = 0: every record is unchecked, no alarm.

res_tx
------

Round-robin among cmd_rx (0), walker (1) and lin_chk (2): the grant goes to
the first requesting source after the last one granted. A two-entry buffer
drives ``res_valid`` and ``res_data`` from registers. A source's ``ready`` is
its grant: high when the buffer has room and the arbiter picks it. It depends
on the buffer state and the requests, never on ``res_ready`` in the same
cycle. With ``res_ready`` high res_tx moves one word per cycle; a word taken in cycle c is valid on res in cycle c+1 at the
earliest. Words of one source keep their order.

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
2L+3, within the 2L+4 target. With L = 0 (BUDGET at the root) the verdict
is valid in cycle 3.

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
  held (x stream: except the withdrawal at TIMEOUT);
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
* legal state encodings in every unit.

Two properties are to be proved by SymbiYosys on the top level:

1. **Bank isolation**: while an experiment is in progress, the walker's
   read bank equals the active pointer, the pointer does not change, and no
   write strobe reaches that bank.
2. **Every RUN ends in a verdict**: an experiment in progress reaches its
   verdict within NODES*(TIMEOUT_CYC+2) cycles, whatever the peers do; a
   verdict held is taken whenever ``res_ready`` is held high.

Both are also written as concurrent SVA in the checkers and run in every
simulation. The SymbiYosys run is not part of this release's checks.
