Protocol models
===============

We check the coherence protocol and the tracker allocation pipeline with two
Murphi models before the tracker RTL settles. Both are checked with rumur by
``make model``, which calls ``dv/model/run.sh``. The script writes one copy of
each model per configuration into ``build/model/`` (or ``$MODEL_BUILD``) by
changing the constants at the top of the committed source, compiles the generated
C with ``cc -O2 -mcx16 -lpthread`` and runs it with two threads under a 4 GiB
address space limit and a 300 s time-out. A configuration fails when rumur
reports an invariant, an assertion, an error, a deadlock or a cover that was not
hit, or when it does not finish. ``run.sh quad`` runs only the configurations
whose name contains ``quad``.

Message model
-------------

``dv/model/protocol.m`` models the messages between sockets and inside them.
Socket 0 is the home of every line. The other sockets (one in duo, two in quad)
request through their bridges, so the home bridge exercises the inbound tracker,
the CompAck table, the export snoop engine and the filter, and the requesting
bridges exercise the outbound tracker and the remote snoop entries.

The model contains:

- caching agents with MOESI states per line. They issue RdShared, RdOwn,
  Upgrade and WbReq, store in M or E, evict clean lines silently and answer WbGo
  with WbData, or with WbCancel when a snoop took the data first. The home socket
  has at most one caching agent;
- the home agent with memory and one transaction per line. It snoops its own
  agents, snoops the bridge through a foreign snoop entry (local requester) or as
  a self-snoop (proxy request), writes dirty snoop data to memory and grants S, E
  or M with data;
- per requesting bridge, outbound entries with a line CAM and wake lists (one
  active entry per line, arrival order), and one remote snoop entry that searches
  the outbound tracker, broadcasts to the local agents, searches again and
  answers;
- at the home bridge, inbound entries with parking behind inbound, CompAck,
  foreign snoop and eviction contexts of the same line, the CompAck table, foreign
  snoop entries, eviction entries with the WbCancel that each can owe, the
  two-phase link writeback with the owner check, and the sharer filter with its
  pins and reservations;
- one filter set of one way, so two lines conflict and every miss on a valid
  entry evicts it;
- per link and direction, one FIFO per virtual channel (REQ, SNP, RSP, DAT). We
  keep order within a VC because the link delivers flits in order and each
  receive queue drains in order. Messages on different VCs are unordered. REQ
  credits count the inbound entries held by a link and SNP credits the remote
  snoop entry, both returned as soon as the entry frees.

A message that the receiving context does not expect in its state is an error.
So is a CompAck, a snoop response or a data message that matches no entry.

The checks are:

- one writer or many readers per line across all caches of all sockets, and at
  most one O copy;
- every valid copy holds the last written value, and every grant is checked
  against it when it is installed. Data is kept as fresh or stale rather than as
  a number. A store marks every other copy of the line stale wherever it is held
  (caches, memory, link messages, tracker buffers), and a stale copy never turns
  fresh again, so a value two stores old is caught as well;
- a socket recorded as owner holds the line in at most one cache, and no other
  remote socket holds it;
- every remote copy is recorded in the filter;
- the home never snoops a line while its grant to the snooped socket is in
  flight;
- deadlock freedom (below).

The owner and filter checks apply only to a quiet line, meaning no inbound,
CompAck, foreign snoop or eviction context, no pin and no home agent transaction
for it. While a transaction is in flight the filter legally lags the caches
(for example between a grant and its CompAck write).

Deadlock is checked in rumur's ``stuck`` mode. A rule may start draining at any
time while work is open, after which the agents issue nothing new and only open
work can move. A draining state with open work and no enabled rule is a
deadlock. The drained state keeps one enabled rule, so it is not reported. The
drain doubles the state count. A single run of duo-2addr with the drain rule
removed, outside ``make model``, had exactly half the states. We did not use
rumur's liveness property here because its proof took most of the run time at
these sizes.

State reduction
~~~~~~~~~~~~~~~

The first quad-2addr model did not finish in 300 s, so the state was reduced
before any stimulus was cut. By our reasoning, none of these changes hides a
state that an invariant, an assertion or the drain check could fail on. It was
not checked by a tool.

- Requesting sockets, lines, caching agents of a socket and inbound entries are
  scalarsets, and rumur's symmetry reduction (its default heuristic) keeps one
  state per permutation. A request takes any free inbound entry, where the RTL
  takes the lowest, because nothing in the protocol depends on the index.
- Fields that mean nothing in the current state are undefined, including a read
  entry's stale flag and every field of a free entry. Pins are a flag in the
  entry that holds them, and the CompAck entry keeps "granted E or M" instead of
  the grant state. A search flag that no rule read was removed.
- Data as fresh or stale (above) merges states that differ only in the value
  written.
- Steps whose effects commute with every other rule are taken together: the
  snoop receive with the first outbound search, the second search with the
  response, the home agent's acceptance of a proxy read with its self-snoop
  issue, the bridge's answer with the home agent's grant, and the arrival of a
  grant with its install at the requesting agent. The windows between the search
  and the broadcast and between the broadcast and the second search stay open,
  because a writeback can move in them.

Pipeline model
--------------

``dv/model/pipeline.m`` models the tracker allocation pipeline cycle by cycle.
One rule firing is one clock cycle, and its parameters choose the cycle's new
request, retirement and move. Each cycle:

- retirement of one owner, with the hand-over of its wake list to the head
  waiter (outbound entries, or CompAck entries in the inbound tracker);
- move of one active inbound entry into a free CompAck table entry. The line
  stays active in the CAM under the CompAck entry, and the wake list moves with
  it;
- allocation of the request in the allocation stage into the lowest entry that
  was free at the start of the cycle. A request whose tracked owner is empty
  becomes the owner, otherwise it joins the tail of the owner's wake list;
- the CAM search stage hands its request to the allocation stage;
- a new request is searched against the registered CAM.

The CAM result is one cycle old when the request allocates. The bypass of the
design review, finding DR-1, is modelled as a tracked owner that follows the
allocations, retirements, hand-overs and moves of the cycle of the search and
of the allocation cycle. Allocation never stalls, because the REQ credits
(inbound) and the per-requester credits (outbound) cover the entries, and the
model asserts that an entry is free.

Sizes are 3 request entries, 1 CompAck entry, 2 lines and 3 requesters with
one request each, so a wake list can hold two waiters. The checks are:

- at most one active transaction per line, CompAck entries included;
- every parked entry is on the wake list of an active owner of its line;
- the tail pointer of every wake list names its last waiter;
- every request is held in exactly one place (a stage, an entry or a CompAck
  entry), becomes owner exactly once and retires only as owner;
- waiters become owners in arrival order;
- every request retires (rumur liveness) and no state is stuck (rumur's
  ``stuttering`` deadlock check).

Configurations and results
--------------------------

The protocol model could not run every configuration at full size within the
300 s limit, so the larger ones are cut down as listed. Every configuration keeps
one REQ credit and one remote snoop entry per link, one CompAck entry, one
foreign snoop entry and one eviction entry.

Quad has three requesting sockets, and the quad configurations model two of them.
The third had no caching agent in any configuration that fits the limit, so its
link would carry nothing. With one REQ credit per link, two inbound entries are
all that two links can hold, and a third entry would never be taken.

.. list-table:: Protocol model configurations
   :header-rows: 1

   * - configuration
     - requesting sockets
     - lines
     - caching agents (home / each requesting socket)
     - outbound entries per socket
     - inbound entries
     - stimulus left out
   * - duo-1addr
     - 1
     - 1
     - 1 / 2
     - 2
     - 1
     - none
   * - duo-2addr
     - 1
     - 2
     - 0 / 1
     - 1
     - 1
     - Upgrade, home-socket requests
   * - quad-1addr
     - 2
     - 1
     - 0 / 1
     - 1
     - 2
     - Upgrade, home-socket requests
   * - quad-2addr
     - 2
     - 2
     - 0 / 1
     - 1
     - 2
     - RdShared, Upgrade, home-socket requests, writebacks and silent evictions
       in the requesting sockets
   * - quad-2addr-evict
     - 2
     - 2
     - 0 / 1
     - 1
     - 2
     - Upgrade, home-socket requests, writebacks in the requesting sockets, an
       agent that holds both lines
   * - quad-2addr-wb
     - 2
     - 2
     - 0 / 1
     - 1
     - 2
     - RdShared, Upgrade, home-socket requests, stores in the requesting
       sockets, an agent that holds both lines
   * - quad-2addr-wb-evict
     - 2
     - 2
     - 0 / 1
     - 1
     - 2
     - RdOwn, Upgrade, home-socket requests, an agent that holds both lines,
       more than four reads and more than one store in the requesting sockets
   * - duo-evsnoop
     - 1
     - 2
     - 1 / 1
     - 1
     - 1
     - Upgrade, writebacks of both sockets, silent evictions in the requesting
       socket
   * - duo-dr7
     - 1
     - 3
     - 1 / 1
     - 1
     - 1
     - RdShared, Upgrade, writebacks of both sockets, silent evictions in the
       requesting socket
   * - quad-3addr-held
     - 2
     - 3
     - 0 / 1
     - 1
     - 2
     - RdShared, Upgrade, home-socket requests, writebacks and silent evictions
       in the requesting sockets, more than four reads

No quad configuration with two lines and unbounded stimulus fits the limit with
remote writebacks and silent evictions together. They are split over three
configurations, and a fourth one joins them under a bound:

- quad-2addr has RdOwn and stores but no RdShared (``SHARED_READS``), remote
  writeback or silent eviction. A line leaves a requesting socket only through a
  snoop or a back-invalidation, and dirty data returns home only in snoop
  responses and eviction writebacks. It had every read until the owed WbCancel
  was modelled. With it, the run did not finish in 300 s, with more than 2
  million states explored on the machine at a load of about 21. Limiting the
  stores to two instead did not finish either.
- quad-2addr-evict adds silent evictions and leaves out remote writebacks.
  It stops after four reads by requesting agents. Every requesting agent
  caches one line at a time (``ONE_LINE``). It issues a
  read only while its other line is invalid or being written back, so it
  changes lines by a silent eviction or after a snoop took its copy.
- quad-2addr-wb adds remote writebacks and leaves out RdShared
  (``SHARED_READS``) and stores in the requesting sockets (``REMOTE_STORES``),
  with one line per agent as above. Every remote copy is then in M, so there is
  no silent eviction, no SnpShared and no O copy. With no store anywhere (the
  home socket has no agent), every copy holds the last written value by
  construction, and the value check cannot fail in this configuration. It
  checks the message flow, the filter, the owner invariants and the drain.
- quad-2addr-wb-evict has remote writebacks and silent evictions together. It
  leaves out RdOwn (``OWN_READS``) and allows four reads (``READ_LIMIT``) and
  one store (``STORE_LIMIT``) in the requesting sockets, with one line per
  agent. The budgets are shared by both sockets and both lines. Once the reads
  are spent, an idle state is allowed to stay idle.

The pair still meets in quad-2addr-wb-evict, because RdShared alone brings every
copy the pair needs. A read with no other holder grants E, which can be dropped
silently, or turned into M by the one store and written back. A second socket's
RdShared then snoops the owner with SnpShared, which leaves an O copy that can be
written back while the reader's S copy is dropped silently. Both sequences take
two reads of one line, so the back-invalidations of the other line still fit in
the budget. The second sequence has a cover (``COVER_WB_EVICT``), which
quad-2addr-wb-evict sets, and the first was reached by reasoning only. SnpInv comes only from back-invalidations here. The
SnpInv of a remote RdOwn meets writebacks in quad-2addr-wb and silent evictions
in quad-2addr-evict.

Between them the quad configurations with two lines never reach:

- a writeback together with a silent eviction, a shared copy or an O copy
  beyond the four reads and one store of quad-2addr-wb-evict;
- a writeback of data older than the last store, so a stale writeback that
  wins over newer data would not be caught;
- an agent that holds one line while it reads the other, together with a
  writeback or a silent eviction, or together with RdShared.

These are checked with one requesting socket in duo-2addr and with one line in
quad-1addr. Larger cuts were tried first, in runs of the model outside
``make model`` on the same machine at a load of 20 to 28. None hit a violation
in the part it explored:

- writebacks and silent evictions with every read, 4.1 million states in 300 s,
  unfinished;
- writebacks alone, more than 2 million states in 300 s, unfinished;
- writebacks and silent evictions with one line per agent, 4.0 million states
  in 529 s, stopped unfinished;
- the same without RdOwn, 3.7 million states in 563 s, stopped unfinished;
- writebacks with one line per agent, RdOwn only and stores kept, 3.3 million
  states in 336 s, stopped unfinished;
- writebacks and silent evictions with one line per agent, no RdOwn and one
  store, 2.45 million states in 300 s, unfinished (before the owed WbCancel was
  modelled);
- the same with RdOwn and at most four reads, 1.6 million states in 174 s with
  a growing queue, stopped unfinished.

Writebacks with one line per agent, no RdOwn and no silent evictions are not a
usable cut, because an agent in S can then never leave it and rumur reports the
idle state as stuck.

Results of the last ``make model`` run (``dv/model/run.sh``) on the 8-core team
machine, shared with other jobs at a load of about 25 (states explored, wall
time of the verifier alone, without rumur and the C compile). In that run
quad-2addr-evict did not finish in 300 s, so it was cut to four reads and run
again on its own; its row gives that run:

.. list-table:: Results
   :header-rows: 1

   * - model
     - configuration
     - states
     - seconds
     - result
   * - protocol
     - duo-1addr
     - 423968
     - 14.6
     - pass
   * - protocol
     - duo-2addr
     - 105004
     - 8.2
     - pass
   * - protocol
     - quad-1addr
     - 66842
     - 8.7
     - pass
   * - protocol
     - quad-2addr
     - 106833
     - 21.8
     - pass, owed WbCancel behind a proxy read and a held eviction reached
   * - protocol
     - quad-2addr-evict
     - 420523
     - 41.5
     - pass (four reads, at a load of about 10)
   * - protocol
     - quad-2addr-wb
     - 1393545
     - 272.2
     - pass
   * - protocol
     - quad-2addr-wb-evict
     - 804071
     - 137.3
     - pass, owed WbCancel behind a proxy read and O writeback meeting a silent
       eviction reached
   * - protocol
     - duo-evsnoop
     - 715073
     - 44.5
     - pass, foreign snoop meets an eviction holding data, owed WbCancel behind
       a local request reached
   * - protocol
     - duo-dr7
     - 716281
     - 84.5
     - pass, DR-7 case, foreign snoop meeting an eviction and owed WbCancel
       behind a local request reached
   * - protocol
     - quad-3addr-held
     - 205718
     - 44.2
     - pass, every eviction entry held for its owed WbCancel reached
   * - pipeline
     - inbound
     - 1705
     - 0.5
     - pass
   * - pipeline
     - outbound
     - 1027
     - 0.3
     - pass
   * - pipeline
     - inbound, memo as written
     - 141
     - 0.0
     - counterexample reproduced (expected)
   * - protocol
     - quad-3addr-held, owed entry free for any lookup
     - 174178
     - 27.4
     - counterexample reproduced (expected)

The verifier ran at less than half its earlier rate in this run. quad-2addr-evict
reported 820 thousand states explored at 215 s, its last progress line, and was
stopped at 300 s. The run before the rule for entries that owe a WbCancel, at a
load of 20 to 40, finished it with 1875625 states in 197.4 s. With six reads it
still ran past 300 s at a load of about 15, so it now stops after four reads by
requesting agents (``READ_LIMIT=4``), which is enough for two silent evictions
and a new read of each line.

The owed WbCancel added states wherever a snoop can take an eviction's data.
In the run before it was modelled, at a load of about 14, quad-2addr-wb had
1172693 states (52.3 s), duo-dr7 712579 (20.0 s) and duo-evsnoop 742417
(12.0 s). The rule for entries that owe a cancel removed some of them again.
quad-2addr-wb had 2220977 states (225.8 s) before the rule and 1393545
(272.2 s) with it, and it uses most of the 300 s limit at this load.

duo-dr7 hits its DR-7 cover, and the drain check finds no deadlock from that
state. By the model's rules the cycle opens because the foreign snoop of the
local RdOwn has its own entry. It takes the eviction's data, and the eviction
entry frees at once for the waiting self-snoop. The WbCancel that the entry owes
is taken by the home agent after the RdOwn completes.

An eviction entry that owes a WbCancel after a snoop took its data (section
Ordering and crossing rules of the specification, a home-agent snoop of a line
under eviction) has three covers:

- ``COVER_CANCEL_PROXY``, the cancel waits behind the proxy read whose
  self-snoop took the data. quad-2addr and quad-2addr-wb-evict set it.
- ``COVER_CANCEL_LOCAL``, the cancel waits behind the local request whose
  foreign snoop took the data. duo-evsnoop and duo-dr7 set it.
- ``COVER_CANCEL_HELD``, a new eviction in the same entry holds its dirty data
  until the home agent has taken the cancel. quad-2addr sets it.
- ``COVER_ALL_HELD``, every eviction entry holds an eviction this way.
  quad-3addr-held sets it.

quad-3addr-held checks whether held evictions can close a cycle. With the rules
as first written, an entry that owed a cancel was free for any lookup, and the
run found the deadlock ``sys/model_owed_cancel_held`` (below). The committed
model contains the change. Its only eviction entry is then free for a lookup of
another line only once the cancel has been taken, and the configuration passes
with the cover reached. ``make model`` also runs it with the change taken out
and fails unless the deadlock is still found.

The cycle needs three lines. The read that waits for an eviction entry holds
the owed line A at the home agent, so A cannot be valid in the filter, and the
held victim is another line B. The lookup that evicted B was not for B, and not
for A either, because the waiting read is the only active read of A at the
bridge. By our reasoning this rules out two lines, which is why quad-2addr
reached a held eviction and passed the drain check before the change. The
reads are limited to four (``READ_LIMIT``), which is exactly what the
deadlock takes. Without the limit the run took 299.9 s at a load of about
25, too close to the limit. That run passed with the change, and without the
change it found the deadlock after 905634 states in 188.2 s.

State counts are after symmetry reduction, so each counts a class of states that
differ only by a permutation of sockets, lines, caching agents or inbound
entries. They cannot be compared with the counts of the model before the
reduction.

The script also runs the pipeline model with the move left out of the bypass,
as the memo reads today, and fails unless that copy still reports the
counterexample ``model_move_bypass`` below. This shows that the wake-list checks
can fail.

What the models leave out
-------------------------

- Lines homed on a requesting socket. Every line is homed on socket 0, so no
  bridge is home and requester at once, and the two roles share no link credits.
- Flit framing, CRC, replay, power states, resets, isolation, fatal link errors,
  error completions and poisoned data.
- The two data flits of a line travel as one message, and a fabric transfer
  between an agent and its bridge or home agent is one step. A snoop broadcast
  reaches every agent of a socket in one step, and the agents' answers are
  combined at once.
- Filter timing. A lookup, check or write is one step, with no port arbitration,
  retention or NRU state. The filter has one set of one way.
- The allocation arbiter of the outbound tracker and its rotation. Any waiting
  request can allocate.
- Entry and credit counts. Every configuration has one REQ credit and one
  remote snoop entry per link, one CompAck, foreign snoop and eviction entry, and
  one or two outbound and inbound entries, far below the specification's counts.
  Quad configurations model two of the three requesting sockets. With one
  eviction entry, an owed WbCancel never waits at the home agent together with
  the WbReq of another entry for the same line, and a lookup never chooses
  between an entry that owes a cancel for its line and one that owes nothing.
- Credits other than REQ and SNP. RSP and DAT always sink, and the link queues
  are sized so that the model asserts they never overflow. The home agent
  queues every WbReq at once, so the fabric's WbReq credits
  (``fab_wb_out_credit``) are left out, and so is an eviction that waits for
  one while the credits are held by WbReqs queued behind locked lines.
- Wake lists at the home bridge are kept as an arrival rank per line, and the
  head entry wakes only when its line has no blocker left. A writeback whose
  owner check then finds a new blocker parks again at the tail.
- The reduced stimulus of the cut-down configurations (table above). A foreign
  snoop that meets an eviction of its line is reached only by duo-evsnoop and
  duo-dr7, which have a home-socket agent and two or three lines. The DR-7 cycle
  needs the third line, because the self-snoop that waits for the eviction entry
  is for neither the victim in the way nor the line being evicted. The model has
  a cover for each case (``COVER_EVICT_SNOOP``, ``COVER_DR7``), and a
  configuration that sets one fails unless rumur reaches the case. duo-dr7 sets
  both and duo-evsnoop the first. With remote writebacks and silent evictions
  kept, duo-evsnoop explored 4.9 million states in 300 s with about 400
  thousand still queued, so it leaves them out (``WRITEBACKS``,
  ``SILENT_EVICTS``). duo-dr7 leaves out RdShared as well (``SHARED_READS``),
  because with it the run explored 2.4 million states in 300 s. Neither
  unfinished run hit a violation in the part it explored. A foreign snoop that
  meets an eviction is therefore not checked together with remote writebacks or
  silent evictions, and the DR-7 case not together with shared reads.
- Two caching agents in one requesting socket together with two lines. By our
  reading, a duo configuration needs both to reach
  ``model_self_snoop_own_eviction`` (below), and none is run.
- Livelock in the protocol model. The drain check finds states with no way out,
  not cycles without progress. The pipeline model has a liveness check.

Decisions
---------

Where the memo leaves a choice open we took the following reading.

- The remote snoop entry always broadcasts to the local agents, also when its
  first search takes the data of a writeback (``SRCH_DATA``). Skipping the
  broadcast would leave another agent of the socket in S, which is possible after
  a SnpShared left one agent in O and another in S.
- A writeback entry counts as awaiting its data (``SRCH_BUSY``) from allocation
  until the agent's WbData lands, parked entries included. The model keeps no
  flag for it, because the broadcast and the second search run in every case.
- The second search of the remote snoop entry never waits, because the agent's
  WbData lands in the outbound buffer in the step that answers WbGo. If the first
  search or the broadcast already supplied dirty data, the second search leaves
  the writeback alone (it is judged stale at the home).
- The owner check of a link writeback parks on ``rsp_evicting`` until the
  reservation is written, also when the eviction entry has already finished.
- The filter write of a remote writeback clears the writer's bit in the current
  entry. The write of a foreign snoop writes the holders that it saw.
- An eviction entry sends its WbReq in the step that its back-invalidation
  responses are complete. The bridge answers the home agent's WbGo at once, so
  WbGo and WbData (or WbCancel) are one step.
- A home-agent snoop (self or foreign) that finds an eviction of its line waits
  for the back-invalidation responses and takes the data, and the eviction entry
  frees at once. If the WbReq was sent, the entry's txn owes a WbCancel, which
  the home agent takes when it next serves the line. A new eviction in that
  entry keeps its dirty data and sends no WbReq until then (``E_HELD``), because
  both would carry the same txn. An eviction whose WbReq was not yet sent owes
  nothing.
- An entry that owes a WbCancel for line A is free only for a lookup of A.
  Only a read that the home agent serves before the cancel can look A up, and
  that read holds its way once the lookup is done, so the cancel is taken after
  it and a held eviction never waits on a lookup that waits for the entry. The
  specification states the rule in its Eviction section.
- The home agent serves the requests waiting for a line in any order, which
  includes the specification's arrival order. An owed WbCancel is the exception.
  Requests that were already waiting when the snoop took the eviction's data may
  go before it, and later ones may not, because they reached the home agent
  after the eviction's WbReq. Without the rule the model would serve a later
  request first, which the specification does not allow.
- A self-snoop that finds its own line under eviction takes the data and
  answers the home agent in the same step, and the entry frees. It looks the
  line up for a way afterwards, and its grant waits for that way. Looking up
  first would make the answer wait for a free eviction entry, while an eviction
  waiting for this request's CompAck can hold the last one.
- A self-snoop that finds no free eviction entry still proceeds on a hit,
  because the RTL then checks the filter (FOP_CHECK) instead of looking it up.
- The owner invariant is "at most one cache", not "exactly one", because a socket
  that owns a line in E evicts it silently and an owner's writeback leaves no
  copy while the filter still records the owner.

Counterexamples
---------------

Six counterexamples come from the protocol model and one from the pipeline
model. The first five protocol cases are on the memo as written, and
``model_owed_cancel_held`` is on the specification as it read before its rule
for entries that owe a WbCancel. Six are protocol faults and one
(``model_victim_before_lookup``) is an assertion that is too strong. The
committed models contain the proposed change in every case, so the results above
check the protocol with the changes. The pipeline case and
``model_owed_cancel_held`` are rerun by ``make model`` without their change. The
other protocol cases were found while the model was built or reduced, and their
traces are kept here. Each case names the directed test that it becomes, and
all seven are written and pass in ``make test``.
``sys/model_victim_before_lookup`` and ``sys/model_self_snoop_own_eviction`` run
on duo with two caching agents of one socket, where the trace names quad or two
requesting sockets, and the eviction is seen to come before the lookup.
``quad/model_move_bypass`` needs three same-line requests at one inbound
tracker, so it runs on the quad build with three requesting sockets.

``sys/model_compack_before_move``: CompAck reaches the home before the CompAck
table entry exists.

#. Agent 0 of socket 1 sends RdOwn(A). Outbound entry 0 sends LREQ_RD_OWN.
#. Inbound entry 0 issues the proxy RdOwn. The self-snoop misses and the home
   agent grants M.
#. Inbound entry 0 sends the two data flits. Its move into the CompAck table has
   not happened yet (the memo moves it after the flits leave, and a full table
   delays the move further).
#. Socket 1 installs M and returns LRSP_COMP_ACK.
#. The CompAck matches no CompAck table entry and is dropped, so the home agent
   keeps A locked.

Proposed change: the inbound entry sends its grant only when a CompAck table
entry is free and takes that entry in the cycle the first data flit is handed
to the link. The test fills the CompAck table, grants one more read and returns
its CompAck with the shortest PHY latency.

``sys/model_snoop_misses_queued_wb``: a remote snoop misses a writeback that was
still in the request queue.

#. Agent X of socket 1 holds A in M, and its WbReq(A) waits in the fabric port's
   request queue.
#. A local RdOwn(A) at the home makes the foreign snoop send SnpInv(A) to
   socket 1. The remote snoop entry searches the outbound tracker and finds no
   context.
#. The WbReq allocates, WbGo is sent, and X sends WbData to the outbound entry and
   goes to I.
#. The broadcast finds X in I, the answer is SnpRspI without data, and the local
   requester reads the stale memory value.

Proposed change: the remote snoop entry searches the outbound tracker again
after its combined response in every case, not only after ``SRCH_BUSY``, and
takes the data of a writeback entry found holding it. The test holds the
socket's SNP channel toward X so that WbGo reaches X before the snoop.

``sys/model_xsnp_write_after_answer``: a foreign snoop's filter write undoes a
later CompAck write.

#. Socket 1 owns A in M and the filter records it.
#. A local RdOwn(A) makes the foreign snoop send SnpInv(A). Socket 1 answers with
   data, and the foreign snoop answers the home agent before its filter write.
#. The home agent grants the local requester and releases A. Socket 1 reads A
   again, its self-snoop hits the same way and the CompAck table writes
   socket 1 as owner.
#. The foreign snoop's write lands and clears A.
#. Socket 1 holds A while the filter does not record it, and the next local
   RdOwn(A) is not snooped across the link.

Proposed change: the foreign snoop writes the filter before it answers the
home agent. The test holds the filter's write port busy after the foreign snoop's
answer and runs the second remote read.

``quad/model_move_bypass`` (also ``in_tracker/bypass_move``): a request joins the
wake list of an entry that moved to the CompAck table.

#. Cycle 1: requester 0 requests A and misses in the CAM.
#. Cycle 2: requester 0 allocates entry 0 as owner. Requester 1 requests A and
   takes entry 0 from the allocation bypass.
#. Cycle 3: requester 1 parks behind entry 0. Requester 2 requests A and hits
   entry 0 in the CAM.
#. Cycle 4: entry 0 moves to CompAck entry 3 while requester 2 allocates. The
   bypass does not cover the move, so requester 2 joins the list of entry 0,
   which is now free.

Proposed change: the allocation bypass treats a move into the CompAck table as a
hand-over from the inbound entry to the CompAck entry. The test issues three
same-line requests on consecutive cycles and moves the owner in the cycle the
third allocates, and again one cycle earlier.

``sys/model_victim_before_lookup``: the eviction-victim assertion is too strong.

#. Socket 2 holds A. Socket 1's RdShared(A) has inbound entry 1, whose
   self-snoop has been issued but has not yet looked the filter up.
#. Socket 2's RdShared(B) has inbound entry 0, which misses and takes A's way
   as victim.
#. The assertion that a victim never matches an active entry fires. The protocol
   itself is correct, because entry 1's lookup then sees the reservation, waits
   and later evicts B.

Proposed change: the assertion covers only contexts that hold a pin (a
self-snoop past its lookup, a writeback past its owner check, a CompAck entry, a
foreign snoop past its check). The test runs the sequence above on quad and
checks that both reads complete.

``sys/model_self_snoop_own_eviction``: a self-snoop waits for the eviction of its
own line. Found as a deadlock by quad-2addr with writebacks left out, in a run
outside ``make model``. The committed quad-2addr cut reaches the proposed
change (its ``COVER_CANCEL_PROXY`` is a self-snoop that took its own line's
eviction data), with RdOwn in place of the RdShared below.

#. Socket 2 holds A in M, and the filter records it as owner.
#. Socket 1's RdShared(A) takes inbound entry 1. The home agent accepts the
   proxy read and locks A, and the self-snoop has not yet looked the filter up.
#. Socket 2's RdShared(B) in inbound entry 0 misses in the same set, takes A's
   way and starts the eviction of A. Socket 2 answers the back-invalidation with
   its dirty data, so the eviction must write back.
#. Entry 0 completes and the way now holds B.
#. Entry 1's lookup misses on A with B as a valid victim and waits for the only
   eviction entry. The eviction of A waits for the home agent to accept its
   WbReq, and the home agent holds A for entry 1. Nothing can move.

With more eviction entries free, the lookup would instead evict B and answer the
home agent with FRSP_SNP_I while A's dirty data still sits in the eviction
entry, so the home agent would grant stale memory data. We reached this by
reasoning, and the model with one eviction entry does not show it.

Proposed change: a self-snoop whose line is under eviction waits for the
back-invalidation responses, answers the home agent with the eviction's data
(FDAT_SNP_DATA, state I) and frees the eviction entry without a writeback, as a
foreign snoop does. The lookup then runs as a miss. The test fills the set so
that a remote read evicts a line that another socket owns dirty, and holds the
filter port so that a second socket's read of the victim line is accepted by the
home agent before its self-snoop looks the filter up.

``sys/model_owed_cancel_held``: an eviction held for an owed WbCancel takes the
entry that the read ahead of the cancel needs. Found as a deadlock by
quad-3addr-held. Lines A, B and C share the filter's one way, and there is one
eviction entry.

#. Socket 2 holds A in M, and the filter records it as owner.
#. Socket 1's RdOwn(A) takes inbound entry 0. The home agent accepts the proxy
   read and locks A, and the self-snoop has not yet looked the filter up.
#. Socket 2's RdOwn(B) misses and evicts A. The back-invalidation returns
   socket 2's dirty A, and the eviction entry sends WbReq(A), which waits at
   the home agent behind socket 1's read. B's read completes.
#. Entry 0's self-snoop takes the eviction's data and answers the home agent.
   The eviction entry frees and owes the WbCancel for A. Entry 0 now needs a
   way for A, and the way holds B.
#. Socket 2, still holding B in M, sends RdOwn(C). Its lookup misses and evicts
   B into the free eviction entry. The back-invalidation returns dirty B, and
   the entry holds it without a WbReq until the cancel for A is taken. C's read
   completes.
#. Entry 0's lookup misses with C as a valid victim and finds no free eviction
   entry. The home agent holds A for entry 0, so it never takes the cancel, and
   the held eviction of B never sends its WbReq. Nothing can move.

Proposed change: an eviction entry that owes a WbCancel for A is free only for
a lookup of A. In the trace, C's lookup waits and entry 0 evicts B into the
entry, which holds B's data. Entry 0's read completes, the home agent takes the
cancel, and the eviction of B writes back and frees the entry for C.

The test builds the same situation with every eviction entry of the duo
build. H's fabric stops returning WB credits, so four WbReqs of lines whose
self-snoops are held at H take all four credits while they wait behind the
proxy reads. Dirty evictions of a fifth set take the other entries and wait for
a credit, and further reads of that set wait for an entry. The self-snoops are
then released one at a time. After each release no read of the fifth set may
complete until the home agent has taken that line's WbCancel, and at the end
every read completes with the four WbCancels taken.

On the RTL without the rule, a read of the fifth set completed before the home
agent took the first WbCancel, and the first released read then never
completed, so the hang watchdog ended the test. That is the cycle of the
trace. With the rule the test passes.
