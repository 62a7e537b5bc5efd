latacunga-hn interface specification
====================================

latacunga-hn is the home node of one address-interleaved slice of a 32-core server
die. Every coherent request for a line of the slice is ordered here. The snoop-filter
directory decides which caches must be snooped, the trackers run each request to its
end, and memory is reached over AXI4. This document gives what is seen at the ports
and registers, fully enough to verify the block without its RTL. Where a rule here
and the RTL disagree, this document decides.

The block has one clock and one active-low asynchronous reset. It runs at 360 MHz.

Builds
------

Three builds share the RTL. Each is picked by its file list, which names one
configuration package.

.. list-table::
   :header-rows: 1

   * - Parameter
     - lhn36
     - lhn128
     - layout
   * - Requester agents
     - 36
     - 128
     - 36
   * - Agent ID width
     - 6
     - 7
     - 6
   * - Presence format
     - 36-bit vector
     - four 7-bit pointers, coarse overflow
     - 36-bit vector
   * - Directory sets x ways
     - 2,048 x 16
     - 2,048 x 16
     - 256 x 16
   * - Trackers
     - 64
     - 64
     - 16
   * - Trackers reserved for writebacks and evicts
     - 8
     - 8
     - 8
   * - Victim entries
     - 8
     - 8
     - 8
   * - Line blocks (see Line blocks)
     - 16
     - 16
     - 8
   * - Home ID width (trackers, then victim entries, then line blocks)
     - 7
     - 7
     - 5
   * - Transaction ID width
     - 8
     - 8
     - 8
   * - File list
     - ``rtl/lhn36.f``
     - ``rtl/lhn128.f``
     - ``rtl/lhn_layout.f``

Addresses are 48 bits and lines are 64 bytes, so a line address is address bits 47 to
6. The directory set is address bits 20 to 10 (17 to 10 in the layout build). A home ID
names a tracker (0 to trackers-1), a victim entry (trackers to trackers+7) or a line
block (trackers+8 to trackers+8+line blocks-1, so 72 to 87 in lhn36 and lhn128 and 24
to 31 in the layout build). The agent that receives a home ID echoes it, so the home
can find the transaction.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Group
     - Signals
     - Direction
     - Flow control
   * - Clock and reset
     - ``clk``, ``rst_n``
     - in
     - ``rst_n`` asynchronous, active low
   * - Request
     - ``req_valid``, ``req_ready``, ``req_msg``
     - in
     - valid/ready
   * - Snoop response
     - ``srsp_valid``, ``srsp_ready``, ``srsp_msg``
     - in
     - valid/ready, always ready after initialization
   * - Data in
     - ``din_valid``, ``din_ready``, ``din_msg``
     - in
     - valid/ready, always ready after initialization
   * - Response
     - ``rsp_valid``, ``rsp_msg``, ``rsp_credit_return``
     - out
     - fabric credits
   * - Snoop
     - ``snp_valid``, ``snp_msg``, ``snp_credit_return``
     - out
     - fabric credits
   * - Data out
     - ``dout_valid``, ``dout_msg``, ``dout_credit_return``
     - out
     - fabric credits
   * - Memory
     - ``m_axi_*``
     - master
     - AXI4
   * - Registers
     - ``apb_*``
     - slave
     - APB4
   * - Interrupt
     - ``irq``
     - out
     - level, active high

Every message port is a packed structure. Its fields are packed most significant first
in the order of the tables below, so the first field holds the top bits. Widths that
differ between builds are given as lhn36 / lhn128 / layout.

Request message (``req_msg``, 203 / 204 / 203 bits)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - lhn36 bits
     - Meaning
   * - ``header_parity``
     - 1
     - 202
     - even parity over ``op``, ``src``, ``txn``, ``credit_used``
   * - ``payload_parity``
     - 1
     - 201
     - even parity over ``addr`` and the atomic fields
   * - ``op``
     - 4
     - 200:197
     - opcode (table below)
   * - ``src``
     - 6 / 7 / 6
     - 196:191
     - requesting agent
   * - ``txn``
     - 8
     - 190:183
     - requester's transaction ID, returned in every answer to the request
   * - ``credit_used``
     - 1
     - 182
     - the request spends a granted credit of its class
   * - ``addr``
     - 48
     - 181:134
     - byte address (line requests use bits 47:6)
   * - ``amo_op``
     - 4
     - 133:130
     - atomic operation
   * - ``amo_size64``
     - 1
     - 129
     - atomic operand size, 1 for 64 bits, 0 for 32 bits
   * - ``amo_posted``
     - 1
     - 128
     - posted atomic (completion instead of a result)
   * - ``amo_operand``
     - 128
     - 127:0
     - bits 63:0 the operand or swap value, bits 127:64 the compare value of a
       compare-and-swap

Even parity means that the parity bit equals the XOR of the covered fields.

.. list-table::
   :header-rows: 1

   * - ``op``
     - Request
     - Class
   * - 0
     - ReadShared
     - read
   * - 1
     - ReadUnique
     - read
   * - 2
     - CleanUnique
     - read
   * - 3
     - WriteBackFull
     - writeback
   * - 4
     - WriteBackPartial
     - writeback
   * - 5
     - Evict
     - writeback
   * - 6
     - ReadNoSnp (non-coherent read)
     - read
   * - 7
     - WriteNoSnp (non-coherent write)
     - read
   * - 8
     - Atomic
     - read
   * - 9
     - Sync (see Sync operations)
     - read
   * - 10
     - ReduceLine (see Line reductions)
     - read
   * - 11 to 15
     - reserved, treated as a header error
     -

``amo_op`` codes are 0 add, 1 and, 2 or, 3 xor, 4 swap, 5 signed min, 6 signed max,
7 unsigned min, 8 unsigned max, 9 compare-and-swap, 10 FP add, 11 FP min, 12 FP max.
For an atomic, ``addr`` is the byte address of the operand, aligned to its size. A Sync
request carries its operation in ``amo_op`` and the address of its 64-bit word in
``addr``.

Response message (``rsp_msg``, 94 / 95 / 92 bits)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - lhn36 bits
     - Meaning
   * - ``parity``
     - 1
     - 93
     - even parity over every other field
   * - ``op``
     - 3
     - 92:90
     - 0 Comp, 1 CompDBID, 2 DBID, 3 Retry, 4 CreditGrant, 5 AtomicResult
   * - ``dest``
     - 6 / 7 / 6
     - 89:84
     - receiving agent
   * - ``txn``
     - 8
     - 83:76
     - the request's transaction ID (0 in a CreditGrant)
   * - ``home_id``
     - 7 / 7 / 5
     - 75:69
     - tracker that serves the request, for write data; for a CompAck, the tracker or
       the line block that waits for it (see Line blocks)
   * - ``status``
     - 2
     - 68:67
     - 0 OK, 1 error, 2 poisoned
   * - ``credit_class``
     - 1
     - 66
     - 0 read, 1 writeback (Retry and CreditGrant)
   * - ``grant``
     - 2
     - 65:64
     - state granted by a dataless Comp: 0 none, 2 unique (E)
   * - ``result``
     - 64
     - 63:0
     - atomic result (the old value), zero otherwise

Snoop message (``snp_msg``, 74 / 76 / 72 bits)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - lhn36 bits
     - Meaning
   * - ``parity``
     - 1
     - 73
     - even parity over every other field
   * - ``op``
     - 2
     - 72:71
     - 0 forward-shared, 1 forward-unique, 2 recall, 3 invalidate
   * - ``dest``
     - 6 / 7 / 6
     - 70:65
     - snooped agent
   * - ``owner``
     - 7 / 7 / 5
     - 64:58
     - home ID of the tracker or victim entry, returned in the answer
   * - ``attempt``
     - 2
     - 57:56
     - attempt number, 0 for the first send, returned in the answer
   * - ``line``
     - 42
     - 55:14
     - line address (address bits 47:6)
   * - ``fwd_agent``
     - 6 / 7 / 6
     - 13:8
     - forwards only: the requester that receives the line
   * - ``fwd_txn``
     - 8
     - 7:0
     - forwards only: the requester's transaction ID

Snoop-response message (``srsp_msg``, 18 / 19 / 16 bits)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - lhn36 bits
     - Meaning
   * - ``parity``
     - 1
     - 17
     - even parity over every other field
   * - ``op``
     - 2
     - 16:15
     - 0 CompAck, 1 InvAck (copy dropped, it was clean), 2 NoCopy, 3 FwdDone
       (forward served, the copy was clean)
   * - ``src``
     - 6 / 7 / 6
     - 14:9
     - answering agent
   * - ``owner``
     - 7 / 7 / 5
     - 8:2
     - home ID from the snoop, or from the data or Comp for a CompAck
   * - ``attempt``
     - 2
     - 1:0
     - attempt number of the snoop answered (0 for CompAck)

Data-in message (``din_msg``, 309 / 310 / 307 bits)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - lhn36 bits
     - Meaning
   * - ``header_parity``
     - 1
     - 308
     - even parity over ``kind``, ``src``, ``owner``, ``attempt``, ``beat``
   * - ``payload_parity``
     - 1
     - 307
     - even parity over ``poison``, ``mask``, ``data``
   * - ``kind``
     - 2
     - 306:305
     - 0 write data, 1 snoop data (recall or invalidate answered with dirty data),
       2 snoop-forward data (forward served, dirty copy home), 3 reserved
   * - ``src``
     - 6 / 7 / 6
     - 304:299
     - sending agent
   * - ``owner``
     - 7 / 7 / 5
     - 298:292
     - home ID from the DBID or the snoop
   * - ``attempt``
     - 2
     - 291:290
     - snoop data: the attempt answered; write data: 0
   * - ``beat``
     - 1
     - 289
     - 0 for bytes 31:0 of the line, 1 for bytes 63:32
   * - ``poison``
     - 1
     - 288
     - the beat's data is poisoned
   * - ``mask``
     - 32
     - 287:256
     - byte enables; bit i covers data bits 8i+7:8i
   * - ``data``
     - 256
     - 255:0
     - beat data

Every data message is two beats, beat 0 first. Beats of different messages may
interleave. A beat whose mask is zero is still sent.

Data-out message (``dout_msg``, 283 / 284 / 281 bits)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - lhn36 bits
     - Meaning
   * - ``header_parity``
     - 1
     - 282
     - even parity over ``dest``, ``txn``, ``home_id``, ``grant``, ``beat``
   * - ``payload_parity``
     - 1
     - 281
     - even parity over ``poison``, ``data``
   * - ``dest``
     - 6 / 7 / 6
     - 280:275
     - receiving agent
   * - ``txn``
     - 8
     - 274:267
     - the request's transaction ID
   * - ``home_id``
     - 7 / 7 / 5
     - 266:260
     - tracker or line block, for the CompAck
   * - ``grant``
     - 2
     - 259:258
     - 0 none (non-coherent read), 1 shared, 2 exclusive
   * - ``beat``
     - 1
     - 257
     - beat number
   * - ``poison``
     - 1
     - 256
     - the beat's data is poisoned and must not be consumed as good
   * - ``data``
     - 256
     - 255:0
     - beat data

A data-out line is two beats in consecutive cycles, beat 0 then beat 1. Lines sent by
the home are always clean: the home never hands out a dirty line.

Memory port
^^^^^^^^^^^

The AXI4 master has a 6-bit ID, 48-bit addresses and 256-bit data. Every transfer is
one full line: ``ARLEN``/``AWLEN`` 1, ``ARSIZE``/``AWSIZE`` 5, ``INCR`` bursts, the
address aligned to 64 bytes. ``WSTRB`` carries the bytes to write, which may be none in
a beat. ``WUSER`` (one bit) marks a poisoned beat, and ``RUSER`` (one bit) returns it.
Memory keeps one poison bit per beat. It stores the bytes of a poisoned beat like any
others, whatever the home wrote there, so a later read returns them with the poison,
and a whole-line write of a line read from memory writes them back unchanged. A beat
written with all 32 strobes takes ``WUSER`` as its poison, and a beat written with
fewer keeps its poison and adds ``WUSER``, so the bytes that a partial write leaves in
place keep theirs. At most 32 reads and 16 writes are outstanding. ``RRESP`` or
``BRESP`` of ``SLVERR`` or ``DECERR`` is an error (see Errors). Responses with
different IDs may come back in any order.

The home takes one R beat per cycle into a queue of two, and ``RREADY`` is low only
while that queue is full. Each beat is then written into its line buffer bank, where a
data-in beat takes the bank's write port first. A memory beat that meets a data-in
beat in its bank waits in the bank's memory skid register and is written in the next
cycle without data-in there. The queue stops only while a beat of that bank already
waits and data-in still holds the bank, and, for beat 1, while beat 0 still waits. A
read counts as done for its tracker once its beat 1 is written, so a line is never
sent or merged ahead of its memory data. For example, when a recall's beat 0 and a
memory beat 0 meet, the recall beat is written first and the memory beat one cycle
later, and no ready drops. ``random_throughput`` prints how often a memory beat
waits, and the line buffer checker asserts that no read is done while its beat waits.

The memory port has taken a write once it has copied both beats out of the line buffer
into its own W buffer. The writer's line buffer is free from that cycle, even while the
W channel is still held by memory, and memory order is kept by the W buffer and the
memory ID rule. Every rule below that waits for the memory port to take a write means
this copy, never the W handshake.

Register port
^^^^^^^^^^^^^

APB4 with 12-bit addresses and 32-bit data, without wait states. ``PSTRB`` and
``PPROT`` are ignored, and ``PSLVERR`` flags an unmapped offset. See Registers.

Flow control
------------

The request, snoop-response and data-in channels use valid and ready. A transfer
happens in a cycle with both high. The sender must hold the message stable while
valid waits for ready.

Snoop answers and data are always sinkable. ``srsp_ready`` and ``din_ready`` are low
only during reset and the directory initialization, and the home never waits on
anything else before taking them. ``req_ready`` is also low during reset and
initialization, and otherwise drops only while the queue of retries and credit grants
toward the response channel is full. The home never back-pressures a request because
its trackers are busy. It answers Retry instead.

The response, snoop and data-out channels have no ready. Each has a credit counter
that is loaded at reset (8 credits on each channel in every build) and counts one
credit per response message, one per snoop message and one per data-out beat. The
home sends only while it holds a credit. The receiver returns one credit with a
one-cycle pulse on the channel's credit-return input, and it may return a credit in
any cycle, including the one in which it receives a message. A data-out line starts
only when the home holds two credits, so its two beats go out back to back. Returning
more credits than were used is a protocol error of the receiver and is not checked.

Output arbitration is round robin over the sources of each channel. A source that
holds a message is served before any other source of the channel is served twice.

Parity
------

Every message carries even parity as given in its table. The home checks the request,
snoop-response and data-in channels and generates parity on its outputs.

.. list-table::
   :header-rows: 1

   * - Error
     - Home action
   * - Request header parity, or a reserved opcode (11 to 15)
     - The request is dropped. No answer is sent, because its source, transaction ID
       or opcode cannot be trusted. The event is logged and counted.
   * - Request payload parity
     - The request is answered with Retry of its class and counts as a retried
       request (an owed credit). It is never applied. The event is logged and counted.
   * - Snoop-response parity
     - The answer is dropped, logged and counted. The snoop it answered is recovered
       by the timeout and resend.
   * - Data-in header parity
     - The beat is dropped, logged and counted. The bytes of a lost snoop-data beat
       cannot be recovered, because the agent gave up its copy when it answered, so
       the snoop is marked lost (see Timeouts and resends), and the line is written
       to memory poisoned, and sent poisoned to the requester where the home serves
       it. Lost write data is recovered by the tracker watchdog.
   * - Data-in payload parity
     - The beat is taken and marked poisoned. The event is logged and counted.

Request classes, retry and credits
----------------------------------

Requests belong to two classes. WriteBackFull, WriteBackPartial and Evict are the
writeback class. Every other request, Atomic, Sync and ReduceLine included, is the read class. Each accepted request takes
one tracker, and its line buffer has the same index.

Eight trackers are reserved for the writeback class. A writeback-class request may
take any free tracker that is not held for a granted credit. A read-class request may
take a free tracker only while at least eight minus the writeback-class trackers in
flight would still be free afterwards. Trackers held for granted credits count as
taken. For example, with 64 trackers, 56 reads in flight and no writebacks, the next
read is retried while a writeback is still accepted.

A request that cannot take a tracker is answered with Retry carrying its class and its
transaction ID, and one owed credit is added for its requester and class. When a
tracker frees and a requester is owed a credit, the tracker is held for the next owed
requester in round-robin order and a CreditGrant with the class is sent to it. A freed
tracker goes first to an owed writeback-class credit, and to a read-class credit only
while the reserve rule still holds after holding it and fewer than one read-class
credit per eight trackers (8 in lhn36 and lhn128, 2 in the layout build) is granted
and not yet used. A freed tracker that no grant may take is free for any request. A
requester that receives a CreditGrant resends one retried request of that class with
``credit_used`` set. That request consumes the held tracker and is never retried. A request that sets
``credit_used`` without holding a credit of its class is logged and counted as credit
misuse, and is then handled as an uncredited request.

A retried request must wait for a CreditGrant of its class and is then resent with
``credit_used`` set. A CreditGrant can reach the requester before the Retry that owed
it, because grants and retries leave through separate paths to the response channel,
so the requester counts grants per class and spends one when its Retry arrives. Resending it without a credit would leave its owed credit
behind, and the tracker later held for that credit would stay idle. The round robin
over owed credits visits every requester with an owed credit before any requester is
granted twice.

The limit on read-class grants is there because a held tracker does no work until its
requester resends, and on a busy request port that takes about a hundred cycles. For
example, with 28 read-class trackers held in this way, only a few trackers are left
for new requests, many of them are retried, and the retries and resends keep the port
busy and the resends slow. With the limit, at most 8 trackers wait for resends in
lhn36, and the owed credits beyond them are granted as the earlier grants are used.
The limit changes when grants go out but not their order, so the round-robin bound
above holds.
The ingress testbench checks the limit against its reference model, and
``random_throughput_uniform`` measures retries per completed request.

A request from a quarantined agent is answered with Comp of status error and is not
applied.

Agent protocol
--------------

Directory states are I (no entry), S (shared, the presence set holds every agent that
may have a copy) and O (owned, one agent holds the line exclusive or modified). The
presence set is a superset of the cached copies. R is the requester, O the recorded
owner and P the presence set.

An agent has at most one request outstanding per line. It may drop a shared line
silently, but it sends Evict for a clean exclusive line and a writeback for a dirty
one. Requests that grant a cache state (ReadShared, ReadUnique, CleanUnique) end with
data or a dataless Comp, and the requester answers with CompAck, whose ``owner`` is
the ``home_id`` it received. The home holds the line until the CompAck arrives, in its
tracker or in a line block (see Line blocks), so a later snoop can never overtake the
data at the requester. ReadNoSnp, WriteNoSnp,
writebacks, Evicts and atomics have no CompAck.

Writebacks and WriteNoSnp send their data only after the home returns a data-buffer
ID (CompDBID or DBID). The data is two beats, kind write data, ``owner`` set to the
``home_id`` received. A retried write therefore never has data in flight.

Request table
^^^^^^^^^^^^^

The lookup writes the state the line will have when the transaction ends, in the
same pass. The table gives every pair of request and directory state.

.. list-table::
   :header-rows: 1
   :widths: 14 18 36 16 16

   * - Request
     - Directory at lookup
     - Home action
     - Requester receives
     - Directory after
   * - ReadShared
     - I
     - memory read
     - data, E
     - O by R
   * - ReadShared
     - S, R in P or not
     - memory read
     - data, S
     - S, P plus R
   * - ReadShared
     - O by another agent
     - forward-shared to O; O sends the line to R and its dirty copy home, which
       is written to memory
     - data from O, S
     - S, O and R
   * - ReadShared
     - O by R
     - memory read (R has lost its copy)
     - data, E
     - O by R
   * - ReadUnique
     - I
     - memory read
     - data, E
     - O by R
   * - ReadUnique
     - S, P holds agents other than R
     - invalidate P minus R, memory read in parallel, data sent after the last ack
     - data, E
     - O by R
   * - ReadUnique
     - S, P is R alone
     - memory read
     - data, E
     - O by R
   * - ReadUnique
     - O by another agent
     - forward-unique to O, dirty copy home and written to memory
     - data from O, E
     - O by R
   * - ReadUnique
     - O by R
     - memory read
     - data, E
     - O by R
   * - CleanUnique
     - S, R in P
     - invalidate P minus R, Comp after the last ack
     - Comp, grant E
     - O by R
   * - CleanUnique
     - S, R not in P
     - served as ReadUnique
     - data, E
     - O by R
   * - CleanUnique
     - I
     - served as ReadUnique
     - data, E
     - O by R
   * - CleanUnique
     - O by another agent
     - served as ReadUnique (forward-unique)
     - data from O, E
     - O by R
   * - CleanUnique
     - O by R
     - Comp
     - Comp, grant E
     - O by R
   * - WriteBack (full or partial)
     - O by R
     - CompDBID, data written to memory with byte strobes
     - CompDBID
     - I
   * - WriteBack
     - I, S, or O by another agent (the line was taken by a snoop first)
     - Comp without DBID; R discards its data
     - Comp
     - unchanged
   * - Evict
     - R in P
     - R removed from P
     - Comp
     - P minus R, I when P is empty
   * - Evict
     - R not in P
     - none
     - Comp
     - unchanged
   * - ReadNoSnp
     - I or S
     - memory read
     - data, grant none
     - unchanged (no entry is made)
   * - ReadNoSnp
     - O (R included)
     - recall to O and memory read in parallel, dirty bytes merged over memory
       data, dirty bytes written to memory
     - data, grant none
     - I
   * - WriteNoSnp
     - I
     - DBID, write data to memory with strobes, Comp once the data has arrived
     - DBID, then Comp
     - I
   * - WriteNoSnp
     - S
     - DBID, invalidate every sharer (R included), write, Comp after the data and
       the last ack
     - DBID, then Comp
     - I
   * - WriteNoSnp
     - O
     - DBID, recall O, written bytes win over recalled dirty bytes, memory write
       with strobes for both, Comp after the data and the answer
     - DBID, then Comp
     - I
   * - Atomic
     - line not in the atomic line cache
     - invalidate or recall every copy (R included), memory read in parallel,
       merge, execute, install the line in the atomic line cache
     - result or Comp with status, after the last ack and the execution
     - I, line in the atomic line cache
   * - Atomic
     - line in the atomic line cache
     - executed by the atomic line cache
     - result or Comp with status, when the operation leaves the ALU
     - unchanged
   * - ReduceLine
     - line not in the atomic line cache
     - invalidate or recall every copy (R included), memory read in parallel,
       merge, install the line in the atomic line cache, DBID, execute once the
       operand is in (see Line reductions)
     - DBID, then Comp with status after the execution
     - I, line in the atomic line cache
   * - ReduceLine
     - line in the atomic line cache
     - DBID, executed by the atomic line cache once the operand is in
     - DBID, then Comp with status after the execution
     - unchanged

A forward that the owner answers with NoCopy makes the home read memory and send the
line itself, in the state the forward would have granted. The directory is written as
for the forward. This happens when the owner's Evict crossed the forward.

A ReadShared or ReadUnique from an agent already in P is served as the table says for
the state, and R is simply kept in P. The home keeps no record of which sharers still
hold their copy.

Snoop answers
^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Snoop
     - Agent holds
     - Agent answers
     - Agent state after
   * - invalidate
     - S or nothing
     - InvAck or NoCopy
     - I
   * - recall
     - M (dirty)
     - snoop data, both beats, mask giving the dirty bytes
     - I
   * - recall
     - E or S (clean)
     - InvAck
     - I
   * - recall
     - nothing
     - NoCopy
     - I
   * - forward-shared
     - M
     - line to R (grant S), snoop-forward data home
     - S
   * - forward-shared
     - E
     - line to R (grant S), FwdDone home
     - S
   * - forward-unique
     - M
     - line to R (grant E), snoop-forward data home
     - I
   * - forward-unique
     - E
     - line to R (grant E), FwdDone home
     - I
   * - any forward
     - nothing
     - NoCopy, nothing to R
     - I

The line that the owner sends to R travels outside the home. It carries R's
transaction ID (``fwd_txn``), the snoop's ``owner`` as home ID and the granted state.

An agent answers every snoop that finds dirty data with that data, also while its own
writeback of the line waits for its data-buffer ID. NoCopy is allowed only when the
agent holds no dirty data, which happens when its Evict crossed the snoop or it dropped
a shared copy. When such a writeback then gets Comp without DBID, the agent discards
its data. Without this rule the dirty data would be lost when a writeback crosses a
forward: the home would read stale memory for R and then tell the former owner to
discard.

A forward is settled only by the owner's answer. The requester's CompAck never settles
it, so the tracker waits for both. If a CompAck could settle the forward, a dirty copy
delayed in the mesh behind the CompAck would be dropped as a duplicate and never
written to memory.

Completion rules
^^^^^^^^^^^^^^^^

* ReadShared and ReadUnique data is sent after the memory data and, where sharers are
  invalidated, after the last ack. Data from an owner is sent by the owner.
* CleanUnique Comp is sent after the last ack.
* WriteBack CompDBID is sent at once. The tracker retires when both write beats have
  arrived and the memory port has taken the write.
* WriteNoSnp DBID is sent at once. Comp follows the data and the last answer of the
  invalidations or recall.
* Evict Comp is sent at once.
* A posted atomic completes like a value-returning one, after its last ack and its
  execution, and its Comp carries the status.
* A tracker retires when its completion or data has been sent, its CompAck has arrived
  where one is required, every snoop has been answered, and its memory write has been
  taken by the memory port. A tracker whose data or Comp carried the home ID of a line
  block does not wait for the CompAck: it retires once everything else is done, and
  the line block waits for the CompAck in its place (see Line blocks).

A tracker retires once its last message has been handed to the output arbitration,
not when it leaves the port, and its home ID can then be given to a new request. This
is safe because every message that an agent answers (data or Comp that needs a
CompAck, CompDBID, DBID) keeps the home ID it carries (a tracker's or a line block's)
until the answer arrives. A line counts as handed over once both of its beats have
been read from the line buffer into the data-out queue, so a tracker's line buffer
holds nothing that still has to leave when the tracker retires. A Comp that needs
no answer, or a non-coherent read's data, may therefore still be on its way while its
home ID already serves the next request, and an agent must not use the home ID of
such a message. For the same reason, messages of two transactions on one line can
leave on different output channels in either order. The home's order is the order of
its own actions, as given under Ordering.

Ordering
--------

The order in which the home accepts requests (without Retry) is the home's order for
each line, and every read returns the last write or atomic result in that order. A
write, CleanUnique or atomic completes only after every invalidation ack, so a
payload-then-flag handoff between cores is safe.

.. list-table::
   :header-rows: 1

   * - Requests meet on
     - Outcome
   * - the same line
     - Served one at a time in acceptance order. A request that finds an active
       tracker on its line waits behind the line's last tracker and starts when its
       predecessor retires, or, when the predecessor handed its CompAck wait to a line
       block, when that line block frees. Because a state-granting request lets the
       next one start only after its CompAck, a later snoop never reaches the requester
       before its data.
   * - the same set, different lines
     - Order free. Lookups run back to back at one per cycle, and a lookup that
       follows another of its set within four cycles takes the newer row. A miss in a
       set whose enabled ways are all valid evicts a victim (see Victim buffer). A miss
       whose candidate ways are all busy, or that finds no victim entry, is replayed
       with its cause.
   * - different lines
     - Order free.
   * - a line block
     - A line block is the head of its line until its CompAck arrives or its wait is
       recovered by the watchdog (see Line blocks). A request for the line waits
       behind it, or behind the line's last tracker if there is one.
   * - the victim buffer
     - A victim entry is the head of its line until its snoops are answered and its
       memory write is taken. A request for the line waits behind it, and a lookup
       that finds the line in the victim buffer looks up again once the entry has
       finished.
   * - a line in the atomic line cache
     - An atomic goes to the cache's operation queue once everything ahead of it on
       the line is queued, and a reduction once that holds and its operand is in
       (see Line reductions). A non-atomic request makes the cache drain the line's
       queued operations, write the line to memory and drop it, and then proceeds.
   * - memory IDs
     - A read of a line is not issued while any write to that line is in flight,
       including a write that its own tracker started after the read was
       requested. It waits for the response of the last of them. A
       write of a line with a write in flight uses the same AXI ID, so memory applies
       them in order. Everything else is order free.
   * - credits
     - A freed tracker goes to owed credits in round-robin order, writeback class
       first. Uncredited requests that arrive while trackers are held for grants see
       those trackers as taken.
   * - a snoop and a writeback or Evict of the same agent
     - See Snoop answers. A writeback that finds its agent no longer the owner is
       stale and completes without DBID.

Snoops, timeouts and quarantine
-------------------------------

A snoop goes to one agent per message, with the home ID of its tracker or victim
entry and an attempt number that starts at 0. Every answer returns both. The snoop
unit keeps, per home ID, the agents still pending, the latest attempt sent, and how
many snoops of each attempt are still unanswered. A snoop-data answer counts when its
beat 1 arrives. If no beat 0 of the job's snoop data was taken before it, the answer
still counts and the snoop is marked lost. A job that settles while a beat 0 waits for
its beat 1 is marked lost too, whatever the snoop type.

An answer is taken when its agent is pending for the home ID and its attempt is at
most the latest one sent. It is a duplicate when the home ID's job is still running,
the job snooped the agent and the attempt still has unanswered snoops, but the agent
is no longer pending (it has already given its final answer). A duplicate is dropped,
logged and counted, and it still counts as the answer to its attempt. An answer from
an agent that the job did not snoop is unexpected. Every other answer is unexpected
too: it is logged with its agent and type, counted and dropped, and data in it is
never written.
A CompAck that no tracker or line block is waiting for is logged and dropped the same
way.

Timeouts and resends
^^^^^^^^^^^^^^^^^^^^

A programmable timeout per home ID (``SNOOP_TIMEOUT``) starts when the job's last
snoop of an attempt is queued for the snoop channel, so it also runs while that snoop
waits for snoop-channel credit. At most two snoops wait for credit, and a snoop or
resend behind them starts no timer until it is queued. When it expires with snoops of
any attempt still unanswered, the snoop is resent as the same type, with the same line and
forward fields, to the agents still pending that have not answered at all, with the
next attempt number. This happens up to three times, so attempts 0 to 3 can be sent.
The resend leaves between ``SNOOP_TIMEOUT`` and ``SNOOP_TIMEOUT`` + 17 cycles after
the attempt's last snoop, when the snoop channel has credits. Every expiry counts one
snoop timeout, also one that only waits (below), and each resend of a job counts one
resend. With ``SNOOP_TIMEOUT`` at 0 nothing times out and the home waits for every
answer.

A NoCopy answer to a forward that was sent once makes the home read memory and send
the data. After a resend, the home sends data only when every attempt has been
answered or the last timeout has expired, no attempt was answered with a forward, and
the requester's CompAck for the forward (with the tracker's home ID) has not arrived.
That CompAck shows that the owner served the forward, even when its FwdDone or
snoop-forward data was lost.

Resends follow three rules, which the message model showed to be needed:

* A no-data answer (NoCopy or InvAck) to a recall or forward is final only when every
  attempt sent to that agent has been answered. A NoCopy to a resent recall that
  overtakes the data answer of an earlier attempt would otherwise settle the recall
  and drop the dirty data. Such an answer is held: the agent gets no further resend,
  and the answer becomes final when no attempt of the job has unanswered snoops, or
  when the timeout of attempt 3 expires (see below). A data answer or FwdDone from a
  held agent replaces the held answer.
* An agent serves a forward only while it holds the line exclusive or modified.
  Otherwise it answers NoCopy, so a repeated forward that reaches the former owner
  in S cannot send the line twice.
* A tracker that has resent a snoop stays the head of its line, and keeps its home
  ID, until every attempt has been answered or the last timeout has expired. Holding
  only the ID is not enough, because a late attempt could still act on a line its
  agent has taken again.

A timeout that expires when no agent is silent, but an attempt still has unanswered
snoops, sends nothing. This is the case when an answer is held, and when an agent
answered a resend while its answer to an earlier attempt is still on its way. The
attempt number advances and the timer restarts, up to the timeout of attempt 3, so
the job waits at most as long as with three resends. A NoCopy to attempt 0 that is
held while the FwdDone to attempt 1 is still on its way must therefore not make the
home send the line again, and an InvAck slower than the timeout is never taken by a
later job of the home ID. When the timeout of attempt 3 expires with nobody silent,
the job settles and its held answers become final. The home takes the answers still
missing then as lost. When a held answer of a recall or forward becomes final this
way, the snoop is marked lost, because its agent may have answered the missing
attempt with dirty data that the home never took. An agent whose final answer is
data or FwdDone gave nothing on the missing attempt, because the tracker keeps the
line from it until the job ends, and an invalidation is never marked lost this way,
because a sharer holds no dirty data. A sharer that answered an invalidation with
snoop data and lost a beat of it is the exception: that job is marked lost and the
line is written to memory whole and poisoned.

A snoop marked lost is handled as under Quarantine: the requester and memory get the
line poisoned. A forward marked lost whose requester's CompAck has arrived is not
served again by the home, which only writes the line to memory poisoned.

The snoop unit therefore reports a job done when no agent is pending and no attempt
has unanswered snoops, when the timeout of attempt 3 expires, or at a quarantine
(below). So a home ID whose job resent a snoop, or still waits for an answer to an
earlier attempt, is not reused until every attempt is answered or the timeout of
attempt 3 expires (design review R-5). Agents' answers must arrive before that
timeout, because the home cannot tell a later one from an answer to the next job of
the home ID. For a forward the same bound holds for the line that the owner sends to
the requester and for the requester's CompAck: a forward marked lost whose CompAck
has not arrived by then is served by the home, and a requester that got the owner's
line as well would see two lines for one request.

A job sends nothing more once it has settled. A resend that is still waiting to be
sent when its job settles, for example because a quarantine settled the job, is
dropped and sends no snoop. It was counted as a resend when its timeout expired and
stays counted. A job or resend that is part way through its snoops sends
none of the rest from the cycle after it settles. Only a snoop that is already waiting
for snoop channel credit still leaves. The next job of the home ID can arrive in any
cycle after the done report, and it sends each of its snoops exactly once.

For example, a forward to A1 is resent after its timeout. A1 answers attempt 1 with
FwdDone, and the home keeps the tracker and its home ID. A1's NoCopy to attempt 0
then arrives, is dropped and counted as a duplicate, and only now does the tracker
learn that the forward is done. No data is sent by the home.

Quarantine
^^^^^^^^^^

When the timeout after the third resend (attempt 3) expires, the agents still silent
are quarantined. They are set in the ``QUARANTINE`` registers, the job is counted
once as a quarantine, the requester log records the event (the first silent agent
and the home ID), and the job is reported done with its snoop marked lost. Held
answers of the job become final at the same time.

A quarantined agent is dropped from presence vectors and gets no more snoops. A snoop
already queued for sending when its agent is quarantined may still leave. Its
requests complete with Comp of status error without being applied, and each is
counted. Its snoop answers, CompAcks and data beats are dropped, and each is counted
as a message dropped from a quarantined agent. Its owed credits are dropped, and
trackers held for its granted credits are freed.

A quarantine also releases every CompAck wait on the agent in the cycle it takes
effect. A line block whose requester is the agent frees, and a tracker that waits for
the agent's CompAck stops waiting and retires as soon as its other conditions hold, as
if the CompAck had arrived. The same holds for an agent quarantined while its data or
Comp is still queued for output, whose wait is released when it starts. Each released
wait is counted once in ``QUARANTINE_RELEASE_COUNT``. A wait that its CompAck or the
watchdog ends in that same cycle is not counted there, and a watchdog recovery stays
counted in ``WATCHDOG_COUNT``. The next request for the line then looks up as usual: a
line that the agent held in S is served from memory, and a line that it was granted in
E is a lost line (below). A CompAck that the agent sends later is dropped while it is
quarantined and unexpected after its release.

Every waiter on a quarantined agent completes with poison:

* A job whose pending agent is quarantined, by this job or by another one, is reported
  done once no other agent is pending, with its snoop marked lost. Its tracker sends
  its data with every beat poisoned (status poisoned for a dataless Comp). For a
  recall or forward, or a snoop that brought data, it also writes the whole line to
  memory (all 64 strobes, ``WUSER`` on both beats), because the owner may have held
  the line dirty. A WriteNoSnp whose
  recall is marked lost is written the same way, its own bytes poisoned with the rest,
  and its Comp has status poisoned. A forward marked
  lost is served by the home from memory, poisoned, like a NoCopy, unless the
  requester's CompAck for the forward has arrived.
* A head atomic whose recall is marked lost executes nothing. It is answered with
  status poisoned and ``result`` zero (a posted atomic with Comp of status poisoned),
  its line is not installed in the atomic line cache, and the line is written to
  memory whole and poisoned, as for a recall above. An atomic queued behind it on the
  line then finds its operand poisoned in memory (see Atomics). An atomic whose lost
  snoop was an invalidation executes as usual, because a sharer holds no dirty data,
  unless the invalidation brought snoop data, which makes it a lost recall.
* A tracker that waits for write data from a quarantined agent writes its whole line
  to memory poisoned (all 64 strobes, ``WUSER`` on both beats), sends Comp with status
  error where a Comp is still owed (WriteNoSnp), and retires.
* A directory entry owned by a quarantined agent is a lost line. The lookup treats
  the entry as I (the quarantined owner is dropped), so a ReadShared gets grant E and
  the directory becomes O by the requester. The transaction returns poisoned data
  and writes the whole line to memory with poison (all strobes, ``WUSER`` on both
  beats). An Evict and a writeback from an agent that is not the owner write the line
  the same way, and their Comp still goes out first with status OK. A WriteNoSnp
  that meets a lost line writes its own bytes and poisons the rest: the memory write
  has all 64 strobes, and ``WUSER`` is set on every beat in which the WriteNoSnp did
  not write all 32 bytes, as well as on a beat whose write data was poisoned. A
  WriteNoSnp of the whole line therefore writes it without poison. Its DBID and Comp
  keep status OK. The lost line is logged and counted.

A job that a quarantine settles ends within 46 cycles. Its data, Comp or atomic answer
leaves, and its memory write is issued, at most 46 cycles after the timeout that
quarantined the agent expired, or after the later end of a memory read, write data or
another agent's answer that the job still waits for. The bound holds while the output
channels have credits and the memory port accepts. It leaves room for an expiry that
acts late, for the done report to reach the job's owner and for an atomic's home
time.

Software releases an agent by writing 1 to its bit in the ``QUARANTINE`` registers.
Release clears the bit and nothing else. From the next cycle the agent's requests are
served, it is snooped again, and its answers are taken. The home does not walk the
directory on release. Entries that still list the agent as a sharer only cause extra
snoops, which it answers with NoCopy. An entry that it owned and that no request
touched while it was quarantined names it as the owner again, and a forward or recall
to it is answered NoCopy, so such a line is served from memory without poison.
Software must therefore reset the agent before releasing it, and accept memory as
the last copy of the lines it owned.

Tracker watchdog
^^^^^^^^^^^^^^^^

The watchdog bounds the waits that no timeout covers. It counts in periods of
``WATCHDOG`` cycles, and a tracker or held credit is overdue when a wait started
before the last period boundary is still going at the next one. An overdue wait is
therefore acted on between ``WATCHDOG`` and 2 x ``WATCHDOG`` + 16 cycles after it
began, when at most 16 waits are overdue at one boundary. One wait is recovered per
cycle, so each further overdue wait of the same boundary can add one cycle. A
``WATCHDOG`` of 0 disables it.

.. list-table::
   :header-rows: 1

   * - Wait
     - Starts when
     - Action when overdue
   * - Write data (writebacks, WriteNoSnp)
     - the CompDBID or DBID is handed to the output arbitration
     - Both beats of the line are poisoned, whatever has arrived, and the whole line
       is written to memory (all 64 strobes, ``WUSER`` on both beats). A WriteNoSnp
       gets Comp with status error. The tracker retires, and write data that arrives
       later is unexpected.
   * - CompAck
     - the data or Comp that needs it is handed out
     - The tracker retires, or the line block frees, as if the CompAck had arrived. A
       CompAck that arrives later is unexpected. The recovery log gives the home ID
       that the data or Comp carried (the tracker's or the line block's).
   * - Reduction operand
     - the DBID of a ReduceLine is handed to the output arbitration
     - Nothing is written. The reduction keeps its place in the line order and
       leaves the line cache's operation queue without executing, with Comp status
       error (see Line reductions). Operand beats that arrive later are unexpected.
   * - A tracker held for a granted credit
     - the CreditGrant is queued
     - The tracker is freed, and the credit counts as reclaimed. A request that
       later spends the credit is credit misuse.

Each action is counted (watchdog, or credit reclaim for a held credit), logged in the
recovery log and raises its ``IRQ_STATUS`` bit. A tracker held for a credit whose
request was dropped for header parity is recovered this way.

Patrol scrubber
^^^^^^^^^^^^^^^

While ``CTRL`` bit 0 is set, the scrubber reads one directory set every
``SCRUB_INTERVAL`` + 1 cycles, in increasing set order, wrapping to set 0 after the
last. It uses a directory slot that no lookup wants, so it never delays a lookup, and a
scrub that finds no free slot waits for one. A scrub reads every way and the pLRU
field of the set. A correctable error is corrected and the row written back, and an
uncorrectable one is handled as in a lookup. Both are logged and counted with the
lookup's errors. A scrub never sends a snoop and never changes an entry's state.
``SCRUB_INTERVAL`` values below 16 act as 16.

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - Home action
   * - Unexpected or duplicate snoop answer or snoop data
     - Dropped, logged (agent, type, home ID), counted. Never applied.
   * - Write data from an agent that no tracker expects
     - Dropped, logged, counted.
   * - Credit misuse
     - Logged, counted, request handled as uncredited.
   * - Directory correctable error (one bit in an entry or the pLRU field)
     - Corrected in flight, the row written back, logged (set, way, syndrome),
       counted. No effect on the transaction.
   * - Directory uncorrectable error in an entry
     - Logged (set, way, syndrome), counted, interrupt. The way is disabled and the
       set enters the broadcast-set table (see Broadcast sets).
   * - Directory uncorrectable error in the pLRU field
     - The field is rewritten to its reset value, logged, counted.
   * - Line-buffer correctable error
     - Corrected on read, counted.
   * - Line-buffer uncorrectable error
     - The beat is poisoned on its way out (data-out or memory), logged, counted.
   * - AXI read ``SLVERR`` or ``DECERR``
     - Both beats are poisoned. Data sent to the requester carries the poison, and
       the event is logged.
   * - AXI write ``SLVERR`` or ``DECERR``
     - Logged (line address) and counted, interrupt. The transaction is not retried.
   * - Poisoned write data, snoop data or memory data
     - Kept per beat through the line buffer, written to memory with ``WUSER`` set,
       returned with ``poison`` set. A beat's poison is the OR of the data-in beats
       that wrote any of its bytes, and of the memory beat only when memory supplies
       at least one byte of the final beat (see Poison merge).
   * - Atomic on poisoned data
     - Returns status error and writes nothing. A line with a poisoned beat is never
       installed in the atomic line cache; its merged bytes are written to memory with
       their poison before the tracker retires, whether or not the atomic succeeded.
   * - Snoop timeout after three resends
     - Quarantine, see above. Logged, interrupt.

Poison is never dropped from data that is returned or written: poisoned or
uncorrectable data is never returned as good.

Poison merge
^^^^^^^^^^^^

Dirty bytes win over memory bytes in either arrival order, and the poison follows the
bytes. A memory beat whose every byte ends up overwritten by data-in bytes contributes
no poison, because none of its data remains. A memory beat that still supplies one or
more bytes of the final beat contributes its poison. The poison of a data-in beat always
counts once it has written a byte. For example, take a line owned dirty elsewhere whose
early memory read returns ``SLVERR``. When the recall carries both beats with all 32
bytes dirty and unpoisoned, the line is sent and written as good, and an atomic on it
executes with status OK. When the recall carries a beat with only some bytes dirty, that
beat stays poisoned, and an atomic whose operand lies in it completes with status
error.

An error response on either beat of a memory read poisons both memory beats of the
line, including a beat that arrived before the error, and each then counts by the rule
above. When an atomic reads its line twice (see Atomics), the second read's beats
replace the first read's bytes and their poison, so an error of the first read leaves
no poison behind.

A memory write of recalled or written bytes strobes only those bytes, so its ``WUSER``
is the poison of the data-in beats alone. For example, a partial recall that meets a
memory read returning ``SLVERR`` is written with ``WUSER`` clear when its own data is
good, whichever arrives first, while the line sent to the requester carries the poison
in that beat. A write of a whole line (all strobes) carries each beat's poison as
defined above.

Victim buffer
^^^^^^^^^^^^^

A lookup that must make an entry (ReadShared, ReadUnique or CleanUnique that misses)
takes an invalid enabled way of its set first. When the set has none, it takes the
pseudo-LRU choice among the enabled valid ways that are not busy. A way is busy when an
active tracker holds it from its own lookup, or when an older lookup of the set that is
still in the directory pipeline touched it. The entry found in the chosen way (the
victim) moves to a victim entry in the same directory write that installs the new
entry, and the lookup then proceeds as an ordinary miss. The requester never waits for
the victim.

The victim buffer has eight entries. A victim takes the lowest-numbered available
entry, and the entry's home ID is trackers plus the entry number (64 to 71 in lhn36 and
lhn128, 16 to 23 in the layout build). Its line buffer is the victim line of the same
number. A line in the atomic line cache has no directory entry (its directory state is
I), so it is never chosen as a victim.

Each victim entry runs on its own, and several drain at once, so a slow owner holds up
only its own entry. The entry sends the following, with its home ID in ``owner`` and
attempt 0.

.. list-table::
   :header-rows: 1

   * - Victim state
     - Snoops
     - Memory write
   * - S
     - invalidate to every agent in P (for a coarse lhn128 entry, every agent of
       every set group)
     - none
   * - O
     - recall to the owner
     - when the recall is answered with snoop data: one AXI write of the line with
       ``WSTRB`` giving the dirty bytes and ``WUSER`` the poison of each beat
       (a beat is written even if it has no dirty byte). No memory read is made.

Quarantined agents get no victim snoop. An O victim whose owner is already quarantined
when the entry is made is a lost line: the entry sends no recall, writes the whole line
to memory poisoned (all 64 strobes, ``WUSER`` on both beats), and the lost line is
logged and counted. An O victim whose recall ends with its owner quarantined (the job is
reported done with its snoop marked lost) writes the whole line poisoned the same way,
and is counted as a quarantine of its job only. An S victim drops quarantined sharers
and writes nothing. The victim entry finishes when every snoop has
been answered and its memory write, if any, has been taken by the memory port. Its home
ID is then free for the next victim. The victim's line is not written back to the
directory.

Until it finishes, a victim entry is the head of its line. A request for the line that
is accepted while the entry is active waits behind it, or behind the line's last
tracker if there is one, and starts when its predecessor is done. A lookup that finds
its own line in the victim buffer, either in the entries it checks one cycle after
issue or as a victim carried by the row of an older lookup of its set still in the
pipeline, changes nothing and is replayed. It looks up again once that victim entry has
finished. A read of the line issued after that sees the victim's memory write, because
the memory port orders it behind the write.

A lookup that cannot make its entry is replayed with a cause, and its tracker looks up
again on the following event.

.. list-table::
   :header-rows: 1

   * - Cause
     - Looks up again when
   * - every enabled valid way of the set is busy
     - a tracker or victim entry whose line is in the same set frees, including one
       that frees while the lookup is still in the pipeline
   * - a victim is needed and no victim entry is available
     - a victim entry is handed to it (below)
   * - its own line is in the victim buffer
     - that victim entry has finished

Full-buffer replays are kept in the order in which their lookups were replayed. A victim
entry that frees while any of them waits is held for the oldest, and the other lookups
cannot take it. The oldest then looks up again. If its lookup does not use the held entry
(it now hits, finds an invalid way, or every way is busy), the entry goes to the next
full-buffer replay, or becomes available when none waits. While a full-buffer replay
waits, a lookup that needs a victim is itself replayed for a full buffer, so a stream
of new lookups cannot starve the oldest.

Line blocks
^^^^^^^^^^^

The CompAck of a ReadShared, ReadUnique or CleanUnique whose data or Comp the home sends
itself may be awaited by a line block instead of the tracker, so the tracker and its
line buffer serve the next request while the requester's answer is on its way. There
are 16 line blocks (8 in the layout build), numbered from 0, and line block n has home
ID trackers + 8 + n.

A line block is taken when the tracker's data (its line send) or its dataless Comp is
handed to the output arbitration and a line block is free. The data or Comp then
carries the line block's home ID in ``home_id`` instead of the tracker's, and the
requester's CompAck returns it in ``owner``. When no line block is free, the message
carries the tracker's home ID and the tracker waits for the CompAck itself, as without
line blocks. A request served by a forward (the owner sends the line, and the
forward's ``owner`` is the tracker's home ID) never takes a line block, and neither do
ReadNoSnp, writes, Evicts and atomics, which have no CompAck. Which of the two home IDs
a message carries is not otherwise visible to the requester, which simply echoes it.

From the cycle its line block is taken, a tracker treats a CompAck with the line block's
home ID, from its requester, as its own. It retires as soon as every other condition of
the Completion rules holds (snoops answered, data or Comp sent, memory write taken),
whether or not the CompAck has arrived. If the CompAck has arrived by then, the line
block frees with the tracker. Otherwise the line block keeps the tracker's directory
way busy for victim choice and replays (see Victim buffer), stays the head of the
request's line in place of the tracker, and frees when the CompAck arrives. The
tracker's retirement makes it a free tracker for credits, Retry and the writeback
reserve at once, like any other retirement.

Ordering rule. While a line block is active, it is the head of its line: the line is
blocked from the cycle its tracker retires until the cycle after the CompAck with its
home ID from the requester is taken, or until the watchdog recovers its wait. A
request for the line that was accepted behind the tracker, or that is accepted while
the line block is active, waits behind it in the line's chain in acceptance order, and
the first of them starts (looks up) only after the line block frees. This holds for a
request that neither looks up nor touches the line as well (an atomic with ``amo_op``
13 to 15 or a misaligned address), so the request behind it starts after the CompAck
too. A later request
therefore never looks up, snoops the requester or reads memory for the line before
that CompAck. A line block's way is busy, so no victim is chosen from it, and when the
line block frees, lookups replayed for busy ways in its set look up again, as when a
tracker of the set retires.

* A CompAck that carries a line block's home ID but comes from another agent than the
  requester, or arrives while the line block is free, is unexpected: it is logged and
  counted as an unexpected CompAck and dropped, and changes nothing.
* A CompAck from a quarantined agent is dropped and counted as a message dropped from
  a quarantined agent (see Quarantine), also when a line block waits for it. The
  quarantine itself releases the wait, so the line does not stay blocked (see
  Quarantine).
* The watchdog watches a line block's CompAck wait like a tracker's (see Tracker
  watchdog): when it is overdue, the line block frees as if the CompAck had arrived,
  the recovery is counted and logged with cause CompAck overdue, the requester and the
  line block's home ID, and a CompAck that arrives later is unexpected. A tracker that
  holds a line block and is recovered by the watchdog before it retires (its CompAck
  wait is overdue while it still waits only for that CompAck) retires as if the
  CompAck had arrived, and its line block frees with it. At most one recovery, of a
  tracker or a line block, is made per cycle.
* A reset frees every line block.

Line block home IDs are reused. A line block that frees can be taken again from the
next cycle, so an agent must not send a CompAck twice, as for tracker home IDs.

Broadcast sets
^^^^^^^^^^^^^^

An uncorrectable error in a directory entry disables its way, and the way is not
matched, allocated or updated until software clears it. The error event is raised once,
when the way is disabled. The set is entered in the eight-entry broadcast-set table
(the lowest free entry) with the mask of its disabled ways, or the way is added to the
mask of the set's existing entry. A set counts as a broadcast set while any of its ways
is disabled.

A lookup in a broadcast set that hits an enabled way is served from the entry as usual.
A lookup that misses the enabled ways cannot tell who holds the line, so it sends a
recall to every agent of the build (0 to 35 in lhn36, non-coherent requesters
included), merges any dirty data over memory, writes that data to memory and then
proceeds as a miss. Recall rather than invalidate is used, because any agent may hold
the line dirty. This applies to the lookup whose own read finds the error as well.
An atomic writes nothing at this point, because its merged line goes to the atomic
line cache, or is written whole when it is not installed, as for an atomic on I.
When every way of the set is disabled, a miss that would make an entry is served
without one, since every later lookup of the set broadcasts anyway.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Request
     - Recalled agents
     - Then
   * - ReadShared, ReadUnique, CleanUnique
     - every agent except R
     - served as ReadUnique on I: data, E, the entry made O by R (a victim may be
       needed)
   * - ReadNoSnp
     - every agent, R included
     - data, grant none, no entry
   * - WriteNoSnp
     - every agent, R included
     - DBID at once, written bytes win over recalled dirty bytes, Comp after the data
       and the last answer, no entry
   * - WriteBackFull, WriteBackPartial
     - every agent, R included
     - stale: Comp without DBID, sent after the last answer. R's dirty data reaches
       home as its recall answer, so R has no copy when the Comp arrives.
   * - Evict
     - none
     - Comp, nothing changes
   * - Atomic
     - every agent, R included
     - executes on the merged line, as for an atomic on I

The requester is included for writebacks, atomics and non-coherent requests because
its own dirty copy may be the only current one.

A ninth broadcast set, an uncorrectable error in a set that is not in the table while
all eight entries are valid, puts the whole directory in broadcast mode
(``BCAST_MODE`` bit 0) and raises the broadcast-overflow event. In broadcast mode every
lookup that misses the enabled ways broadcasts as above, in every set.

Software flushes the caches and then writes 0 to bit 31 of a ``BCAST_SET`` register.
The home rewrites every disabled way of that set as invalid with good check bits,
enables it and frees the table entry. The register reads valid until the rewrite has
been made. Software ends broadcast mode by writing 1 to ``BCAST_MODE`` bit 0. A set whose
disabled way was never entered in the table keeps its way disabled, and its next lookup
tries to enter it again, which sets broadcast mode again while the table is full.

An uncorrectable error can hit a set while transactions on it are in flight. Each one
completes correctly.

.. list-table::
   :header-rows: 1

   * - Transaction
     - What it does
   * - A tracker that holds the disabled way from its own lookup
     - Finishes exactly as its lookup result says (snoops, data, completion, memory
       write). The entry it wrote is lost with the way, so the next lookup of its line
       misses and broadcasts.
   * - A tracker whose lookup of the set is still in the pipeline
     - Sees the way disabled, because it takes the newer row. If its line was in that
       way it misses and broadcasts.
   * - A tracker replayed on the set
     - Looks up again on its usual event and sees a broadcast set.
   * - A victim entry of the set
     - Holds its own copy of the entry and finishes normally.
   * - The lookup that found the error
     - If its line was in the disabled way it misses and broadcasts, otherwise it is
       served as usual.

lhn128 presence format
^^^^^^^^^^^^^^^^^^^^^^

An lhn128 entry holds up to four 7-bit agent pointers. A fifth sharer switches the
entry to a coarse vector of sixteen eight-agent groups. A snoop to a coarse entry goes
to every agent of every set group, except the requester where the table leaves R out.
Because a group bit cannot tell whether the requester itself still holds a copy,
CleanUnique on a coarse entry is always served as ReadUnique, with data. An Evict
leaves the group bit set, because other agents of the group may hold copies.

Atomics
-------

Atomics run at home, in the order of their line. A head atomic recalls the owner or
invalidates every sharer, the requester included, and reads memory in parallel. The
operand is taken from the dirty and memory beats as they arrive, dirty bytes winning,
and the operation executes as soon as its word is complete. The line is then installed
in the atomic line cache, which holds 16 lines owned by the home, and later atomics on
the line execute there without a directory lookup.

The memory read of a head atomic leaves when the atomic becomes the head of its line,
alongside its directory lookup, so it is on its way before the recall. Its data is
only used once the lookup has settled. A lookup that finds the line in the victim
buffer waits for the victim entry and looks up again, and the atomic then reads the
line a second time, after its first read has completed. Memory therefore sees two
reads of the line for such an atomic, and only the second one counts.

The operation executes once the last answer and the last memory beat are in, and its
answer leaves before the line is installed. The new word goes into the line buffer,
so the line that is installed, or written to memory when it is not installed, holds
the result.

Operations
^^^^^^^^^^

``addr`` is the byte address of the operand and must be aligned to its size
(``addr[1:0]`` zero for 32 bits, ``addr[2:0]`` zero for 64 bits). Memory is
little-endian: the operand occupies bytes ``addr`` to ``addr`` + size - 1 of the line,
least significant byte first, in beat ``addr[5]``. ``old`` is the value in memory
order before the operation and ``opnd`` is ``amo_operand[63:0]`` (bits 31:0 for 32
bits). The new value is written only where the table gives one.

.. list-table::
   :header-rows: 1
   :widths: 10 14 46 30

   * - ``amo_op``
     - Operation
     - New value
     - Notes
   * - 0
     - add
     - ``old + opnd``, modulo 2\ :sup:`32` or 2\ :sup:`64`
     -
   * - 1, 2, 3
     - and, or, xor
     - ``old & opnd``, ``old | opnd``, ``old ^ opnd``
     -
   * - 4
     - swap
     - ``opnd``
     -
   * - 5, 6
     - signed min, max
     - the smaller or larger of ``old`` and ``opnd`` as two's complement numbers
     -
   * - 7, 8
     - unsigned min, max
     - the smaller or larger as unsigned numbers
     -
   * - 9
     - compare-and-swap
     - ``opnd`` if ``old`` equals the compare value, else nothing is written
     - compare value in ``amo_operand[127:64]`` (bits 95:64 for 32 bits)
   * - 10
     - FP add
     - ``old + opnd`` in binary32 (32 bits) or binary64 (64 bits)
     - see FP rules
   * - 11, 12
     - FP min, max
     - the smaller or larger of ``old`` and ``opnd``
     - see FP rules

Every operation returns ``old``. A value-returning atomic receives AtomicResult with
``old`` in ``result`` (a 32-bit value zero-extended to 64 bits) and status OK. A posted
atomic (``amo_posted`` set) receives Comp with ``result`` zero. Neither has a CompAck.

.. list-table::
   :header-rows: 1

   * - Case
     - Answer
   * - Normal
     - AtomicResult (``old``) or Comp, status OK
   * - The beat holding the operand is poisoned, in memory, in recalled data or in the
       atomic line cache
     - AtomicResult or Comp, status error, ``result`` zero. Nothing is written.
   * - ``amo_op`` 13 to 15, or ``addr`` not aligned to the size
     - Comp or AtomicResult as for the posted flag, status error, ``result`` zero.
       The request keeps its place in the line order but neither looks up the
       directory nor touches the line.

FP rules
^^^^^^^^

FP add follows IEEE 754 for binary32 and binary64 with round to nearest, ties to even.
Subnormal operands and results are kept, never flushed to zero. An exact zero sum of
operands of opposite sign is +0, and -0 plus -0 is -0. A sum that overflows becomes an
infinity of its sign. Any NaN operand, quiet or signaling, and the sum of two
infinities of opposite sign give the canonical quiet NaN (``0x7FC00000`` or
``0x7FF8000000000000``). No exception flags are kept.

FP min and max order -0 below +0. When exactly one operand is a NaN the result is the
other operand, and when both are NaNs the result is the canonical quiet NaN.
Signaling and quiet NaNs are treated alike.

Atomic line cache
^^^^^^^^^^^^^^^^^

A line enters the cache when a head atomic on it has executed with status OK, and the
directory is left at I. Atomics on a cached line are executed in acceptance order, one
new operation per cycle, and each completes as it leaves the ALU. An operation reads
its word from the cache RAM when it leaves the operation queue, and the word is
corrected and registered before it enters the ALU two cycles later. An integer
operation on the same word as the one before it finishes one cycle later, and an FP
add three cycles later, because the result is forwarded.

The hazard unit steers the front request of each line. In every cycle it compares the
line of each tracker that reaches the front of its line with the 16 cache lines and
the line being evicted, and picks one such tracker (the lowest number) for the
operation queue or for a flush. The pick settles late in its cycle, so an operation
waits one cycle in a staging register. When the queue is empty it leaves the cache
RAM from there, and otherwise it enters the queue behind the others. It counts as
queued from the pick on, both for the eviction choice and for a flush. A request that
follows the last queued atomic of its line therefore asks for its flush while that
atomic is still staged, and the flush waits for it. The staging cycle adds one cycle
to the answer of a queued atomic and leaves the rate of one new operation per cycle
unchanged.

A non-atomic request for a cached line, of any type, makes the cache finish the
operations queued ahead of it, write the whole line to memory (all strobes, poison
kept) and drop it. The request then proceeds as an ordinary request from directory
state I. A writeback that meets a cached line is therefore stale and gets Comp without
DBID.

A line is evicted by pseudo-LRU among lines with no queued operation when a new line
is installed, and written to memory the same way. When no line can be evicted, because
every line has operations queued or is pinned, flushing or held poisoned (see Line
reductions), the new line of an atomic or sync request is not installed, and its
atomic writes the merged line to memory before it retires. A line whose merged data has a poisoned beat is never
installed. A line that is not installed is written whole, with all strobes and its
beat poison, whether or not its atomic succeeded.

An uncorrectable error in the cache RAM poisons its beat. The operation on it
completes with status error and writes nothing, and the line is written to memory with
the beat poisoned and dropped from the cache. Operations already queued on the line are
finished first, as for a flush, and those on a poisoned word complete with status error
and write nothing. A later request for the line is served from memory and sees the
poison. A correctable error is corrected and
counted.

Memory is therefore current for a line only while the line is not in the cache. A
non-coherent read of the line, like any other request, flushes it first.

The answers of the operations of one line, the installing atomic's first, leave in
queue order. Each carries the home ID of the tracker that accepted the atomic, and
that tracker is held until its answer has been handed to the output arbitration.

A flushed or evicted line leaves the cache only once the memory port has taken its
write. A request that finds the line flushing or being evicted waits until then and
is served from directory state I, so its own memory read is ordered behind that write
by the memory ID rule. A writeback of the line is copied whole into the line buffer of
the tracker that writes it: the waiting request for a flush, the installing atomic for
an eviction.

An atomic with ``amo_op`` 13 to 15 or a misaligned address neither flushes a cached
line nor enters the operation queue. It is answered once every request ahead of it on
the line has retired or moved into the operation queue and any line block ahead of it
has freed, so its answer can leave before
the answers of queued operations ahead of it.

Sync operations
---------------

A core can wait for a lock or a barrier at home instead of spinning on a shared line.
Its request parks in the waiter table, and the home answers it when the lock is handed
to it or the barrier completes. A sync word is an ordinary 64-bit word of memory, so
plain loads and stores reach it as usual. A sync request is request opcode 9 (Sync),
class read, value-returning, with its operation in ``amo_op``. It takes the line order,
recall and atomic line cache path of an atomic and executes once, in line order, where
an atomic executes. Everything below refers to that execution. A head sync request
installs its line in the atomic line cache whatever its answer, unless the merged line
has a poisoned beat.

.. list-table::
   :header-rows: 1

   * - ``amo_op``
     - Operation
     - Word read as
   * - 0
     - LockAcquire
     - lock
   * - 1
     - LockRelease
     - lock
   * - 2
     - BarrierArrive, with the participant count N in ``amo_operand[31:0]``
     - barrier

A sync request must have ``amo_op`` 0 to 2, ``amo_size64`` set, ``amo_posted`` clear
and ``addr[2:0]`` zero. Any other sync request is malformed and is handled as an
atomic with a reserved ``amo_op`` (see Operations). It is answered with status error
and ``result`` zero, keeps its place in the line order, and touches neither the line
nor the waiter table.

Word formats
^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Meaning
   * - lock
     - 7:0
     - holder agent plus one, 0 when the lock is free
   * - lock
     - 63:8
     - reserved, zero
   * - barrier
     - 31:0
     - arrivals in this generation
   * - barrier
     - 32
     - generation
   * - barrier
     - 63:33
     - reserved, zero

A lock word is malformed when a reserved bit is set or when bits 7:0 exceed the
number of agents of the build. A barrier word is malformed when a reserved bit is
set. Whether a word is a lock or a barrier is decided by the request that executes
on it. Software must not mix lock and barrier requests on one word, and when it does
the rules below still apply as written.

Answers
^^^^^^^

Every sync request receives exactly one AtomicResult. A request of an agent that is
quarantined when it is accepted gets Comp with status error instead, as any request of
a quarantined agent. The AtomicResult's ``home_id`` is the tracker that accepted the
request for an answer sent when the request executes, and 0 for the answer of a
parked waiter, whose tracker has retired by then. With status OK,
``result[63]`` is the done flag and ``result[62:0]`` is bits 62:0 of the word as the
request's own operation found it. For a parked waiter this is the word when it
parked. With status error or poisoned, ``result`` is zero.

The answer of a waiter that a request hands the lock to or wakes may leave before
that request's own answer, because both are ready in the same cycle.

A request that would park while every entry of the waiter table is taken is not
queued. It is answered at once with status OK and the done flag clear. Software then
spins on the word with plain loads (on the generation bit for a barrier) or sends the
request again.

Outcomes
^^^^^^^^

The waiters of a word are the entries of the table that are parked on its address,
in park order. The head waiter is the one that parked first. A handover to the head
waiter writes the head waiter's agent plus one into the word, and answers the head
waiter with done and the word it parked on. The table gives the outcome of a request
whose agent is not quarantined, found on a good word of its kind. Rows are taken in
order, and the first that matches applies.

.. list-table::
   :header-rows: 1
   :widths: 16 26 22 36

   * - Request
     - Word before
     - Word after
     - Answers and waiters
   * - LockAcquire
     - free, no waiters
     - requester plus one
     - done to the requester
   * - LockAcquire
     - free, with waiters (a plain store freed it)
     - head waiter plus one
     - handover to the head waiter, then the requester parks behind the other
       waiters, or is not queued
   * - LockAcquire
     - held by a quarantined agent
     - unchanged
     - status poisoned to the requester
   * - LockAcquire
     - held by any other agent, the requester included
     - unchanged
     - the requester parks, or is not queued
   * - LockRelease
     - held by the requester or by a quarantined agent, with waiters
     - head waiter plus one
     - done to the releaser, handover to the head waiter
   * - LockRelease
     - held by the requester or by a quarantined agent, no waiters
     - 0
     - done to the releaser
   * - LockRelease
     - free, with waiters
     - head waiter plus one
     - status error to the releaser (a release error), handover to the head waiter
   * - LockRelease
     - free without waiters, or held by another agent that is not quarantined
     - unchanged
     - status error to the releaser (a release error)
   * - BarrierArrive
     - N zero, or count at least N
     - unchanged
     - status error to the requester
   * - BarrierArrive
     - count plus one below N
     - count plus one, generation kept
     - the requester parks, or is not queued
   * - BarrierArrive
     - count plus one equal to N
     - count 0, generation flipped
     - done to the requester, and done to every waiter of the word

A barrier completion therefore wakes exactly the waiters parked on the word before
it. An arrival that executes after the completion finds count 0 and parks behind
them, even while their answers are still on their way. For example, with N = 3, two
arrivals park, the third completes the barrier and gets done with the word it found
(count 2), and the two waiters get done with counts 0 and 1, in park order. A fourth
arrival then parks on count 0 of the next generation.

A request that is not queued still writes the word as its row gives (count plus one
for a barrier arrival).

Requests on bad words and from quarantined agents take precedence over the table,
in this order:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - The requester is quarantined
     - Status error. Nothing is written and no waiter is touched.
   * - The word is poisoned (in memory, in recalled data or in the atomic line cache)
     - Status error to the requester and nothing written. Every waiter of the word
       is answered with status poisoned, because no later request could wake it.
   * - The word is malformed for the request's operation
     - As for a poisoned word.

A plain store that frees a lock word leaves its waiters parked. The next LockAcquire
hands the lock to the head waiter and then parks, and the next LockRelease hands it
on with a release error, as the table gives. A plain store that writes a malformed
word strands nothing, because the next sync request on the word answers its waiters
with status poisoned.

Waiter table
^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Build
     - lhn36
     - lhn128
     - layout
   * - Waiter table entries
     - 64
     - 128
     - 16

An entry is taken when its request parks and is free again once egress has taken its
answer. A request that executes in the cycle after egress takes an answer can use
that answer's entry. Every answer of a parked waiter leaves through the wake queue,
a source of the response channel with its own place in the round robin, one answer
per cycle. The wake queue holds one answer at its output until egress takes it. It
then offers, from the next cycle, the answer of the oldest parked entry among those
made ready before that cycle, whatever made them ready. An answer is made ready in
the cycle in which the request that hands over the lock, completes the barrier or
finds the word poisoned or malformed executes, or in which the cancel or quarantine
that removes the waiter takes effect. With nothing held at its output, the wake queue
therefore offers a handed-over lock's answer in the cycle after the release executes.
The waiters of one word are answered in park order, except that a cancel, a poisoned
or malformed word and a quarantine answer the waiters they remove at once.

A parked waiter's tracker retires where it would have retired had the request been
answered when it executed. A request from the atomic line cache's operation queue
retires when it executes. A head request retires once its line is installed in the
cache, or once the line's memory write has been taken when it is not installed, so
a line that the request recalled is written before its tracker frees. Parked
waiters hold no tracker, line or credit. Only LockAcquire and a BarrierArrive that
does not complete its barrier ever take an entry, so a full table never blocks the
requests that would free one.

The table keeps, for every lock waiter, the holder of its lock. A waiter that parks
on a held lock records the agent in the word, and every handover records the new
holder for the waiters left on the word. A plain store is not seen by the table.

Quarantine and cancel
^^^^^^^^^^^^^^^^^^^^^

When an agent is quarantined, the table answers at once:

* every waiter of the agent itself with status error (a quarantine removal), and
* every lock waiter whose recorded holder is the agent with status poisoned.

A waiter removed in this way leaves its word's FIFO, and a handover never picks it.
A later LockAcquire of a lock held by the agent gets status poisoned, and a
LockRelease from any agent frees it. When a handover has already made the agent the
holder and its done answer is still in the wake queue, that answer is sent, and the
other waiters of the lock are answered with status poisoned. A request of the agent
that is still chained behind another request of its line when the agent is
quarantined gets status error when it executes. A barrier that waits for a
quarantined participant is left to software, which cancels it.

Software cancels the waiters of one word, or of every word, with ``SYNC_CANCEL``.
Each waiter that the cancel removes is answered with status error. A waiter that has
already been handed a lock or woken by a barrier is not affected, and a request that
parks after the cancel took effect stays parked.

A quarantine or a cancel that takes effect within two cycles of a sync request's
execution on the same word may be seen by that request or not. Otherwise the order
of these events and the sync requests is the order in which they happen.

A request in that window that does not see a quarantine is handled as if it had
executed just before the quarantine, so the quarantine's answers also cover what the
request did. A waiter that it parked for the quarantined agent is answered with
status error, a lock waiter that it parked behind a lock the agent holds is answered
with status poisoned, and a handover that it made to the agent is treated as above
for a new holder whose answer is still queued. For example, A1 holds a lock and is
quarantined in the cycle in which the LockAcquire of A2 executes on the mask from
before. A2 parks behind A1 and is then answered with status poisoned, as if it had
parked just before the quarantine. A request in the window can also see the
quarantine in part. A LockRelease by another agent that frees a lock of the
quarantined agent in that window can hand the lock to the head waiter before the
quarantine answers the waiters, and the quarantine then poisons only the waiters
left. A cancel has no such rule. A request in its window
that does not see it and parks stays parked, because software can cancel again.

Registers and counters
^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 12 22 8 10 48

   * - Offset
     - Register
     - Access
     - Reset
     - Fields
   * - 0x0D0
     - ``SYNC_CANCEL_LO``
     - RW
     - 0x0
     - 31:3 word address bits 31:3
   * - 0x0D4
     - ``SYNC_CANCEL_HI``
     - RW
     - 0x0
     - 15:0 word address bits 47:32
   * - 0x0D8
     - ``SYNC_CANCEL``
     - RW
     - 0x0
     - 0 start (writing 1 starts a cancel, reads 1 until it has taken effect),
       1 every word (the address is then ignored). A start written while a cancel
       is in progress is dropped
   * - 0x0DC
     - ``SYNC_OCCUPANCY``
     - RC
     - 0x0
     - 15:0 entries taken now, 31:16 highest number of entries taken since the
       last write. A write sets the high-water mark to the entries taken now
   * - 0x0E0
     - ``SYNC_ERR_LOG``
     - RW1C
     - 0x0
     - last sync error (below)
   * - 0x0E4
     - ``SYNC_ERR_ADDR_LO``
     - RO
     - 0x0
     - 31:3 word address bits 31:3 of the logged error
   * - 0x0E8
     - ``SYNC_ERR_ADDR_HI``
     - RO
     - 0x0
     - 15:0 word address bits 47:32 of the logged error
   * - 0x100 + 4k, k = 28 to 34
     - sync counters
     - RC
     - 0x0
     - 31:0 saturating count, as the other event counters

.. list-table::
   :header-rows: 1
   :widths: 8 8 28 56

   * - k
     - Offset
     - Counter
     - Counts one per
   * - 28
     - 0x170
     - ``SYNC_PARK_COUNT``
     - request parked in the waiter table
   * - 29
     - 0x174
     - ``SYNC_WAKE_COUNT``
     - waiter answered with done, counted when egress takes the answer
   * - 30
     - 0x178
     - ``SYNC_NOT_QUEUED_COUNT``
     - request answered not queued
   * - 31
     - 0x17C
     - ``SYNC_RELEASE_ERROR_COUNT``
     - LockRelease answered with status error (not counted for a quarantined
       requester, a poisoned word or a malformed word)
   * - 32
     - 0x180
     - ``SYNC_CANCEL_COUNT``
     - waiter answered with status error by a cancel
   * - 33
     - 0x184
     - ``SYNC_QUARANTINE_COUNT``
     - waiter answered with status error because its own agent was quarantined
   * - 34
     - 0x188
     - ``SYNC_POISON_COUNT``
     - waiter answered with status poisoned (poisoned or malformed word, or a
       quarantined holder)

``SYNC_ERR_LOG`` holds the last sync request answered with status error or
poisoned when it executed, not the first as the other logs do. Bit 0 (valid) is set
by it, and bit 31 (overflow) is set when it replaces an error still logged. Writing 1
to bit 0 clears the whole log, ``SYNC_ERR_ADDR_LO`` and ``SYNC_ERR_ADDR_HI`` included,
and writing 1 to bit 31 clears the overflow bit alone. Its other fields are 3:1 cause (0 release error,
1 poisoned word, 2 malformed word, 3 quarantined requester, 4 barrier count or N,
5 lock held by a quarantined agent), 14:8 agent and 23:16 transaction ID. A
malformed request never reaches the table and is not logged here. Sync errors raise
no interrupt.

Reset drops every waiter without an answer, and the wake queue with it. An agent
that is reset with the home must drop its outstanding sync requests as well. A sync
request that executes in the first cycle after reset finds an empty table.

Line reductions
---------------

A core can add (or min, max, and, or, xor) a whole 64-byte vector into a line at home,
element by element, without taking the line into its cache. Many cores can accumulate
into one line this way, for example a gradient, a histogram or a set of counters, and
the result is read later with plain loads. A reduction is an atomic on every element
of the line at once. It takes the line order, recall and atomic line cache path of an
atomic, runs in the line cache, completes after every invalidation ack and its own
execution, and either applies to the whole line or writes nothing.

A reduction is request opcode 10 (ReduceLine), credit class read, always posted. Its
operand is not in the request but follows as write data: the home answers DBID, and
the requester sends the two beats of the operand line on the data-in channel (kind
write data, ``owner`` the home ID of the DBID), with a byte mask that selects the
elements. The home answers Comp once the reduction has executed. There is no
CompAck.

Request fields
^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning for ReduceLine
   * - ``amo_op``
     - 0 add, 1 and, 2 or, 3 xor, 5 signed min, 6 signed max, 7 unsigned min,
       8 unsigned max, 10 FP add, 11 FP min, 12 FP max
   * - ``amo_size64``
     - element size, 1 for 64 bits (8 elements a line), 0 for 32 bits (16 elements)
   * - ``amo_posted``
     - must be set
   * - ``addr``
     - line address, ``addr[5:0]`` must be zero
   * - ``amo_operand``
     - ignored (still covered by the payload parity)

Element i of a line holds bytes ``size`` x i to ``size`` x (i + 1) - 1, least
significant byte first, so a 64-bit element is one word of the line and beat 0 holds
elements 0 to 3 (or 0 to 7 for 32 bits). For every element the new value is the
scalar operation of the same ``amo_op`` and size (see Operations) with ``old`` the
element of the home line and ``opnd`` the element of the operand line. The FP rules
are those of the scalar atomics, subnormals, signed zeros and the canonical NaN
included.

The byte mask of the operand beats selects elements. An element whose bytes are all
masked off is left unchanged. An element with some but not all of its bytes masked
makes the reduction malformed. A reduction whose mask is zero on both beats executes
and changes nothing.

Outcomes
^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Answer and effect
   * - ``amo_op`` 4 (swap), 9 (compare-and-swap) or 13 to 15, ``amo_posted`` clear,
       or ``addr[5:0]`` not zero
     - Comp with status error, no DBID, nothing written. Handled as an atomic with a
       reserved ``amo_op``: it keeps its place in the line order and touches neither
       the directory nor the line. Logged (cause 0) and counted as a failed
       reduction
   * - An element partly masked, or an operand beat poisoned
     - Comp with status error once both beats are in, nothing written. Logged
       (cause 1 or 2) and counted
   * - Home line poisoned: a lost line, memory or recalled data with a poisoned beat,
       or a line-cache line with a poisoned beat
     - Comp with status poisoned, nothing written, line not installed. When the
       poison is in a head reduction's merged line, it is found before the install,
       so no DBID is sent and no data is asked for. A line-cache error after the
       install is handled as on any pinned line (see DBID and pins). Logged (cause 3)
       and counted
   * - Requester quarantined, or its write data overdue at the watchdog, while the
       operand is awaited
     - The reduction ends with nothing written. It stops waiting for its operand at
       once (within the settle bound of 46 cycles for a quarantine, see
       Quarantine, and within the watchdog bound, see Tracker watchdog, where it is
       also counted and logged as a recovery). It keeps its place in the line order:
       once every request ahead of it on the line has moved into the operation
       queue, it joins the queue and leaves it without executing, its pin ends, it
       answers Comp with status error, and its tracker retires. Operand beats that
       arrive later are unexpected. Logged (cause 4) and counted
   * - Requester quarantined when the reduction is accepted
     - Comp with status error, as for any request of a quarantined agent
   * - Normal: line in the line cache, or brought in
     - DBID, operand into the tracker's line buffer, execution in line order, then
       Comp with status OK. Counted as executed

Every reduction receives exactly one Comp, with ``result`` zero, and at most one DBID.
A Comp without a DBID before it means that no data may be sent.

DBID and pins
^^^^^^^^^^^^^

The operand is held in the line buffer of the tracker that accepted the reduction, so
the home never needs a second line of storage for it. The DBID is sent only once the
line is in the line cache and nothing ahead of the reduction on the line can take it
out, that is, when the line is in the cache and every request ahead of the reduction
on the line is an atomic, a sync request or a reduction that already has its DBID.
The DBIDs of one line are therefore decided in chain order, which keeps a later
reduction from pinning a line that an earlier one is still waiting to see dropped.
DBIDs decided in consecutive cycles share the response channel with the other
answers, so their order at the response port is free. The home applies this rule
when it accepts the reduction, at every wake-up of the reduction's tracker, and when
the line is installed, so the reductions chained behind an install get their DBIDs one
per cycle in chain order. A line that has been chosen as a victim, or that is being
flushed, dropped or held poisoned, counts as not in the cache for this rule.

A reduction whose line is not in the cache when it becomes the head of its line (head
reduction) first runs the flow of a head atomic without executing: it invalidates or
recalls every copy, the requester's included, reads memory in parallel, merges the
line in its own line buffer and, once the last invalidation ack is in, installs the
whole line in the cache, so a cached line never has a copy elsewhere. An install that
evicts a line moves the victim through the same line buffer to memory. The head
reduction sends its DBID only once the install is done and the memory port has taken
the victim's write, both beats (see Memory port), and the buffer's byte masks and poison
are cleared when the DBID is sent, so the operand starts from an empty buffer. With the
W channel held, the DBID can therefore leave and the operand arrive before the victim's
W handshake, and the victim still reaches memory as it was.

A reduction pins its line from the cycle its DBID is decided (for a head reduction,
from its install) until it executes or ends without executing. The victim choice of an
install sees the pins set in the same cycle and never picks a pinned line, nor a line
that is flushing, held poisoned or has queued operations, and a line chosen as a
victim takes no new operation. A head reduction whose install finds no such line
waits until one is available, because it can execute only in the cache, and meanwhile
no new atomic, sync request or reduction is installed ahead of it. A head atomic or
sync request in that case is not installed and writes its merged line to memory (see
Atomic line cache). A pin ends only on the reduction's own data, a quarantine or the watchdog, so
the wait is bounded.

An uncorrectable line-cache error on a pinned line marks the line poisoned and leaves
it in its slot until its last pin has ended. Every operation that reaches it in that
time completes as on a poisoned word and writes nothing: an atomic with status error,
a sync request as in Sync operations, a reduction with status poisoned. The line is
then written to memory with the beat poisoned and dropped. An atomic or sync request
that reaches the head of its chain on such a line still joins the operation queue
and completes as on a poisoned word, because waiting for the drop would deadlock
against a pinned reduction behind it. A reduction without its DBID waits for the drop,
counts the line as not in the cache, and is then served from memory, where it finds
the poison: it completes with status poisoned and gets no DBID. A plain request
waits for the drop as for any flush.

Execution
^^^^^^^^^

A reduction joins the line cache's operation queue, in line order, once its last
operand beat is in its line buffer. Operations behind it on the line wait in the
line's chain until then. When it leaves the queue, the whole line is read from the
cache and the operand beats from the line buffer, and four lanes of 64 bits (each also
two 32-bit integer lanes) apply it one beat per cycle. The lanes register each beat
on entry, then integer operations and FP min and max take one stage, and FP add
three. A line of FP64 adds issues in two cycles and
a line of FP32 adds in four, because the lanes take half a beat of FP32 elements per
cycle. The whole line is written back in one cycle after its last beat, and the Comp
leaves with the line's other answers in queue order. The tracker retires when its Comp
is handed to the output arbitration.

Operations on one line apply in line order whatever their kind. A reduction that
follows a reduction on the same line takes the line forwarded. A scalar atomic or a
sync request that reads a word that a reduction ahead of it is still computing, and a
reduction that reads a line with a word that a scalar operation ahead of it is still
computing, either takes the value forwarded or waits until it is written. The scalar
atomics keep their own timing when no reduction is in flight.

Meeting other requests
^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - A reduction meets
     - Outcome
   * - a plain request on the line (read, write, writeback, Evict, CleanUnique,
       non-coherent access)
     - Line order. A plain request behind a reduction waits until the reduction has
       executed or ended, then flushes the line as for any cached line. A reduction
       behind a plain request waits for it to retire and becomes a head reduction
   * - a directory eviction of the line
     - A reduction in the cache holds no directory entry, so it is not affected. A
       head reduction whose lookup finds its line in the victim buffer waits for the
       entry and looks up again, as an atomic does
   * - a scalar atomic or a sync request on the line
     - Line order, with forwarding or a wait as above
   * - another reduction on the line
     - Line order, one line per reduction, with forwarding
   * - a sync word
     - The reduction acts on the word like a plain store. Parked waiters of a lock
       word stay parked until the next LockAcquire or LockRelease on it, and a barrier
       word's count and generation are changed as the arithmetic says
   * - an eviction of the line from the cache
     - A pinned line is never chosen. A line chosen as a victim counts as not in the
       cache, so a reduction that arrives in the cycle after the choice waits and
       later becomes a head reduction
   * - different lines
     - Order free

The flip test covers reductions: single-bit flips in the line cache are corrected
for reductions as for every other read of the cache.

Reset drops every reduction in flight and every pin with the rest of the line cache.
A reduction accepted in the first cycle after the initialization finds the cache empty
and becomes a head reduction.

Registers and counters
^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 12 22 8 10 48

   * - Offset
     - Register
     - Access
     - Reset
     - Fields
   * - 0x0EC
     - ``REDUCE_ERR_LOG``
     - RW1C
     - 0x0
     - 0 valid, 3:1 cause (0 malformed request, 1 partly masked element,
       2 poisoned operand beat, 3 poisoned home line, 4 quarantine or watchdog while
       the operand was awaited), 14:8 agent, 23:16 transaction ID, 31 overflow
   * - 0x0F0
     - ``REDUCE_ERR_ADDR_LO``
     - RO
     - 0x0
     - 31:6 line address bits 31:6 of the logged error
   * - 0x0F4
     - ``REDUCE_ERR_ADDR_HI``
     - RO
     - 0x0
     - 15:0 line address bits 47:32 of the logged error
   * - 0x100 + 4k, k = 35 and 36
     - reduction counters
     - RC
     - 0x0
     - 31:0 saturating count, as the other event counters

.. list-table::
   :header-rows: 1
   :widths: 8 8 28 56

   * - k
     - Offset
     - Counter
     - Counts one per
   * - 35
     - 0x18C
     - ``REDUCE_COUNT``
     - reduction executed with status OK
   * - 36
     - 0x190
     - ``REDUCE_ERROR_COUNT``
     - reduction answered with status error or poisoned, for any cause of the
       outcome table

``REDUCE_ERR_LOG`` follows the rules of the other logs (first event after a clear,
overflow for later ones), and ``REDUCE_ERR_ADDR_LO`` and ``REDUCE_ERR_ADDR_HI`` are
captured with it, the address bits in place. When the tracker and the line cache
report an error in the same cycle, the tracker's error is logged and the line cache's
sets overflow, even when the log was empty. Reduction errors raise no interrupt. A
watchdog end of a reduction is one event that moves ``WATCHDOG_COUNT`` and the
recovery log (cause 0) as well as ``REDUCE_ERROR_COUNT`` and ``REDUCE_ERR_LOG``
(cause 4). A reduction that holds its DBID on a line that turns poisoned while pinned
still takes its two operand beats, and its Comp with status poisoned follows them.
A reduction whose requester is quarantined, or whose operand is overdue at the
watchdog, keeps its place in the line order, so its Comp with status error follows
the execution of the requests ahead of it on the line. Each of those is bounded by
its own operand, the quarantine and the watchdog.

Reset
-----

``rst_n`` is asynchronous and active low. It is synchronized inside (two flops), so
the block leaves reset two cycles after the pin rises. Reset clears every tracker,
queue, credit counter and log, loads the output credit counters, and starts the
directory initialization, which writes every row invalid with good check bits (one
row per bank per cycle, SETS/4 cycles plus a few). Memory contents are not touched.

No port accepts a transfer while the logic behind it is in reset or in the
initialization. In the first cycle after reset ends, ``req_ready``, ``srsp_ready``
and ``din_ready`` are low, the output valids are low, the AXI valids are low, and the
APB port is usable at once (``PREADY`` high, registers at their reset values).
``req_ready``, ``srsp_ready`` and ``din_ready`` rise together in the cycle after the
initialization ends. An agent or memory model that is reset with the home must drop
its outstanding transactions, because the home keeps none across reset.

The block has one clock domain, so there is no partial reset. Resetting it in
mid-traffic loses every transaction in flight. The AXI slave must be reset with it,
because outstanding bursts are abandoned.

Registers
---------

The registers sit behind the APB4 port, with 12-bit byte addresses and 32-bit data.
Every register is one word at a word-aligned offset, and unused bits read 0. The port
answers every transfer in its access phase (``PREADY`` is always high, also in the
first cycle after reset). Read data is driven in the access phase. A write takes
effect at the end of its access phase, so the next transfer reads the new value.

A transfer whose setup phase falls in the two cycles of the reset synchronizer is
answered as well: a read returns the reset value, and a write is dropped.

``PSTRB`` is ignored, so every write writes the whole word, and ``PPROT`` is ignored.
An offset that the table does not list is unmapped: a read returns 0, a write is
dropped, and ``PSLVERR`` is high in the access phase. A write to a read-only register
is dropped without ``PSLVERR``. Access types are RO (read only), RW (read and write),
RW1C (writing 1 to a bit clears it, writing 0 has no effect) and RC (any write clears
the whole register).

Map
^^^

.. list-table::
   :header-rows: 1
   :widths: 12 20 8 12 48

   * - Offset
     - Register
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - build
     - 15:0 agents, 23:16 trackers, 31:24 block revision (1)
   * - 0x004
     - ``GEOMETRY``
     - RO
     - build
     - 15:0 directory sets, 23:16 ways
   * - 0x010
     - ``CTRL``
     - RW
     - 0x0
     - 0 patrol scrub enable
   * - 0x014
     - ``SNOOP_TIMEOUT``
     - RW
     - 0x400
     - 15:0 snoop timeout in cycles, 0 disables timeouts and resends
   * - 0x018
     - ``SCRUB_INTERVAL``
     - RW
     - 0x1000
     - 23:0 cycles between patrol scrubs, values below 16 act as 16
   * - 0x01C
     - ``WATCHDOG``
     - RW
     - 0xFFFF
     - 23:0 watchdog period in cycles, 0 disables the watchdog
   * - 0x020
     - ``IRQ_STATUS``
     - RW1C
     - 0x0
     - 17:0 one bit per interrupt cause (table below)
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - 0x7C2A
     - 17:0 enables, same bits as ``IRQ_STATUS``
   * - 0x060
     - ``DIR_ERR_LOG``
     - RW1C
     - 0x0
     - directory syndrome log (table below)
   * - 0x064
     - ``LB_ERR_LOG``
     - RW1C
     - 0x0
     - line-buffer and line-cache syndrome log
   * - 0x068
     - ``REQ_ERR_LOG``
     - RW1C
     - 0x0
     - requester log
   * - 0x06C
     - ``ANSWER_ERR_LOG``
     - RW1C
     - 0x0
     - answer log (snoop responses, CompAcks, data-in)
   * - 0x070
     - ``AXI_ERR_LOG``
     - RW1C
     - 0x0
     - memory error log
   * - 0x074
     - ``AXI_ERR_LINE_LO``
     - RO
     - 0x0
     - 31:0 line address bits 31:0 (address bits 37:6) of the logged memory error
   * - 0x078
     - ``AXI_ERR_LINE_HI``
     - RO
     - 0x0
     - 9:0 line address bits 41:32 (address bits 47:38)
   * - 0x07C
     - ``RECOVERY_LOG``
     - RW1C
     - 0x0
     - watchdog, credit reclaim and lost-line log
   * - 0x080 + 4i, i = 0 to 3
     - ``QUARANTINE0`` to ``QUARANTINE3``
     - RW1C
     - 0x0
     - agent 32i + b in bit b. Reads give the quarantined agents, writing 1
       releases an agent. Bits of agents that the build does not have read 0
   * - 0x0A0 + 4i, i = 0 to 7
     - ``BCAST_SET0`` to ``BCAST_SET7``
     - RW
     - 0x0
     - broadcast-set table entry i: 15:0 disabled-way mask, 26:16 set, 31 valid.
       A write with bit 31 at 0 clears the entry, a write with bit 31 at 1 is
       dropped
   * - 0x0C0
     - ``SCRUB_STATUS``
     - RO
     - 0x0
     - 10:0 next set to scrub, 31 a full pass has completed since reset
   * - 0x0C4
     - ``BCAST_MODE``
     - RW1C
     - 0x0
     - 0 whole-directory broadcast mode, set by a ninth broadcast set. Software
       writes 1 to leave the mode after flushing the caches
   * - 0x0D0 to 0x0E8
     - sync registers
     - per register
     - 0x0
     - cancel command, occupancy and error log of the waiter table (see Sync
       operations, Registers and counters)
   * - 0x0EC to 0x0F4
     - reduction registers
     - per register
     - 0x0
     - error log of line reductions (see Line reductions, Registers and counters)
   * - 0x100 + 4k, k = 0 to 27
     - event counters
     - RC
     - 0x0
     - 31:0 saturating count of event k (table below)
   * - 0x100 + 4k, k = 28 to 34
     - sync counters
     - RC
     - 0x0
     - 31:0 saturating count (see Sync operations, Registers and counters)
   * - 0x100 + 4k, k = 35 and 36
     - reduction counters
     - RC
     - 0x0
     - 31:0 saturating count (see Line reductions, Registers and counters)

Every other offset from 0x000 to 0xFFC is unmapped.

Interrupt
^^^^^^^^^

An event sets its ``IRQ_STATUS`` bit, whether or not the bit is enabled. ``irq`` is
high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero, so it is a level that software
lowers by clearing the status bits or the enables. An event in the same cycle as the
write that clears its bit leaves the bit set. The reset value of ``IRQ_ENABLE`` enables
bits 1, 3, 5, 10, 11, 12, 13 and 14.

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
   * - 0
     - directory correctable error
   * - 1
     - directory uncorrectable error
   * - 2
     - line-buffer or line-cache correctable error
   * - 3
     - line-buffer uncorrectable error
   * - 4
     - memory read error (``RRESP``)
   * - 5
     - memory write error (``BRESP``)
   * - 6
     - request header or payload parity
   * - 7
     - snoop-response, data-in header or data-in payload parity
   * - 8
     - unexpected or duplicate answer, unexpected write data or CompAck
   * - 9
     - credit misuse
   * - 10
     - agent quarantined
   * - 11
     - watchdog action
   * - 12
     - broadcast-set table overflow (whole-directory broadcast mode)
   * - 13
     - lost line
   * - 14
     - line-cache uncorrectable error
   * - 15
     - snoop timeout
   * - 16
     - credit reclaimed by the watchdog
   * - 17
     - message or request from a quarantined agent

Event counters
^^^^^^^^^^^^^^

Each counter counts one cause and stops at 0xFFFFFFFF. Any write clears it, and
events in the cycle of the write are counted after the clear. Every event is counted,
also when several units, or one unit, raise events in the same cycle. Events become
visible in the counters, logs and ``IRQ_STATUS`` no later than 16 cycles after the
transfer, memory response or RAM read that caused them.

.. list-table::
   :header-rows: 1
   :widths: 8 8 28 56

   * - k
     - Offset
     - Counter
     - Counts one per
   * - 0
     - 0x100
     - ``DIR_CE_COUNT``
     - lookup or scrub whose row had a correctable error (entry or pLRU field) and
       no uncorrectable one
   * - 1
     - 0x104
     - ``DIR_UE_COUNT``
     - lookup or scrub whose row had an uncorrectable error
   * - 2
     - 0x108
     - ``LB_CE_COUNT``
     - line-buffer beat read with a corrected error
   * - 3
     - 0x10C
     - ``LB_UE_COUNT``
     - line-buffer beat read with an uncorrectable error
   * - 4
     - 0x110
     - ``ALC_CE_COUNT``
     - line-cache read with a corrected error
   * - 5
     - 0x114
     - ``ALC_UE_COUNT``
     - line-cache read with an uncorrectable error
   * - 6
     - 0x118
     - ``REQ_HEADER_PARITY_COUNT``
     - request dropped for header parity or a reserved opcode (11 to 15)
   * - 7
     - 0x11C
     - ``REQ_PAYLOAD_PARITY_COUNT``
     - request retried for payload parity
   * - 8
     - 0x120
     - ``SRSP_PARITY_COUNT``
     - snoop response or CompAck dropped for parity
   * - 9
     - 0x124
     - ``DIN_HEADER_PARITY_COUNT``
     - data-in beat dropped for header parity
   * - 10
     - 0x128
     - ``DIN_PAYLOAD_PARITY_COUNT``
     - data-in beat taken poisoned for payload parity
   * - 11
     - 0x12C
     - ``UNEXPECTED_ANSWER_COUNT``
     - unexpected snoop response, or unexpected snoop-data beat
   * - 12
     - 0x130
     - ``DUPLICATE_ANSWER_COUNT``
     - duplicate snoop response, or duplicate snoop-data beat
   * - 13
     - 0x134
     - ``UNEXPECTED_WRITE_COUNT``
     - write-data beat or CompAck that no tracker or line block expects
   * - 14
     - 0x138
     - ``CREDIT_MISUSE_COUNT``
     - request with ``credit_used`` set and no credit of its class
   * - 15
     - 0x13C
     - ``RETRY_COUNT``
     - Retry sent, including the Retry of a payload parity error
   * - 16
     - 0x140
     - ``AXI_READ_ERROR_COUNT``
     - memory read answered ``SLVERR`` or ``DECERR``
   * - 17
     - 0x144
     - ``AXI_WRITE_ERROR_COUNT``
     - memory write answered ``SLVERR`` or ``DECERR``
   * - 18
     - 0x148
     - ``SNOOP_TIMEOUT_COUNT``
     - expired snoop timeout (one per job and attempt)
   * - 19
     - 0x14C
     - ``RESEND_COUNT``
     - resend of a job (one per job and attempt, whatever the number of agents)
   * - 20
     - 0x150
     - ``QUARANTINE_COUNT``
     - job whose last timeout quarantined one or more agents
   * - 21
     - 0x154
     - ``QUARANTINE_DROP_COUNT``
     - snoop response, CompAck or data-in beat dropped from a quarantined agent
   * - 22
     - 0x158
     - ``REQ_QUARANTINED_COUNT``
     - request from a quarantined agent, answered with Comp of status error
   * - 23
     - 0x15C
     - ``WATCHDOG_COUNT``
     - tracker or line block completed by the watchdog, one per recovery
   * - 24
     - 0x160
     - ``CREDIT_RECLAIM_COUNT``
     - held credit freed by the watchdog
   * - 25
     - 0x164
     - ``LOST_LINE_COUNT``
     - lookup or new victim entry that found its line owned by a quarantined agent
   * - 26
     - 0x168
     - ``BCAST_OVERFLOW_COUNT``
     - uncorrectable error that found the broadcast-set table full
   * - 27
     - 0x16C
     - ``QUARANTINE_RELEASE_COUNT``
     - CompAck wait of a tracker or line block released by a quarantine

The sync counters (k = 28 to 34) and the reduction counters (k = 35 and 36) follow
the same rules. They are listed under Registers and counters in Sync operations and in
Line reductions.

Logs
^^^^

Each log holds the first event of its group after it was cleared. Bit 0 (valid) is set
by that event, and the other fields are captured with it. An event of the group that
comes while valid is set, or a second one in the cycle that sets valid, sets bit 31
(overflow) and is otherwise only counted. Writing 1 to bit 0 clears the whole log,
overflow included, and re-arms it. Writing 1 to bit 31 clears only the overflow bit.
When units raise events of one group in the same cycle, the log takes the one from
the first unit in this order: ingress, trackers, directory, snoop unit, line buffers,
memory port, line cache, victim engine. Within the snoop unit a data-in event is
taken before a snoop-response event of the same cycle, and a parity error before any
other event.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Log
     - Events
     - Fields
   * - ``DIR_ERR_LOG``
     - counters 0 and 1
     - 0 valid, 1 uncorrectable, 7:4 way, 15:8 syndrome, 26:16 set, 31 overflow
   * - ``LB_ERR_LOG``
     - counters 2 to 5
     - 0 valid, 1 uncorrectable, 2 line cache (0 line buffer), 15:8 syndrome,
       22:16 line index (home ID of the line buffer, or line-cache slot),
       31 overflow
   * - ``REQ_ERR_LOG``
     - counters 6, 7, 14, 20, 22
     - 0 valid, 3:1 cause (0 header parity or reserved opcode 11 to 15, 1 payload parity,
       2 credit misuse, 3 request from a quarantined agent, 4 agent quarantined),
       14:8 agent, 23:16 transaction ID, or for cause 4 the home ID of the job that
       timed out, 31 overflow. For cause 4 the agent is the lowest silent agent
   * - ``ANSWER_ERR_LOG``
     - counters 8 to 13 and 21
     - 0 valid, 3:1 cause (0 unexpected, 1 duplicate, 2 snoop-response parity,
       3 data-in header parity, 4 data-in payload parity, 5 from a quarantined
       agent), 5:4 message (0 snoop response, 1 CompAck, 2 snoop data, 3 write
       data), 7:6 ``op`` of the snoop response or ``kind`` of the data, 14:8 agent,
       22:16 home ID (``owner``), 25:24 attempt, 31 overflow
   * - ``AXI_ERR_LOG``
     - counters 16 and 17
     - 0 valid, 1 write, 3:2 response, 31 overflow. ``AXI_ERR_LINE_LO`` and
       ``AXI_ERR_LINE_HI`` hold the line address, captured with it
   * - ``RECOVERY_LOG``
     - counters 23 to 25
     - 0 valid, 2:1 cause (0 write data overdue, 1 CompAck overdue, 2 credit
       reclaimed, 3 lost line), 14:8 agent (the writer, the requester owing the
       CompAck, the credit holder or the owner of the lost line), 22:16 home ID
       (0 for a reclaimed credit), 23 credit class of a reclaimed credit,
       31 overflow

Fields of a message that failed its parity check are logged as received. A snoop
timeout or a resend is counted only. A Retry is counted only.

The syndrome fields come from the extended Hamming code that protects each RAM word,
with the check bits stored above the data. Data bit i takes the i-th codeword position
from 3 on that is not a power of two, and Hamming check bit j sits at position 2^j and
covers every data position with bit j set. The syndrome is the XOR of the positions of
the flipped bits, with the overall parity mismatch above it, and is zero-extended to
the field. For the 64-bit words of the line buffers and the line cache, bits 6:0 give
the position and bit 7 the parity mismatch. For example, a flip of data bit 37 logs
0xAC, and flips of data bits 11 and 40 log 0x3E.

The C header ``sw/lhn_regs.h`` gives these offsets and fields.

Targets
-------

Targets come from the requirements. Each figure is measured by a test named below.
The README gives the measured values with the make target that ran them.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured by
   * - Random traffic, 32 requesters, 40-cycle memory
     - at least 0.45 line requests per cycle
     - ``random_throughput`` in ``make test``
   * - Random traffic, 32 requesters, 40-cycle memory, lines uniform over every set
     - at least 0.45 line requests per cycle, and our own limit of at most 5 Retry
       responses per 100 completed requests
     - ``random_throughput_uniform`` in ``make test``
   * - Same-set burst of hits
     - one lookup per cycle
     - ``dir_same_set_burst`` in the directory testbench, ``make test``
   * - 32 requesters on one fetch-add line
     - an integer atomic every two cycles, an FP64 add every four
     - ``atomic_hot_int`` and ``atomic_hot_fp64`` in ``make test``
   * - Atomic on a line owned dirty elsewhere
     - at most 14 cycles of home time
     - ``atomic_home_time`` in ``make test``
   * - Single-bit SRAM flips at one per 1,000 accesses
     - no scoreboard mismatch, under 5% throughput loss
     - ``random_flips`` in ``make test``
   * - 32 requesters reducing into one line in the atomic line cache, 64-bit integer
       add
     - at least one reduction every 3 cycles
     - ``reduce_hot_int`` in ``make test``
   * - The same with FP64 add, and with FP32 add
     - one reduction every 4 cycles
     - ``reduce_hot_fp64`` and ``reduce_hot_fp32`` in ``make test``
   * - FP64 add reduction on a line owned dirty elsewhere, with a free line-cache slot
     - at most 28 cycles of home time, excluding the owner round trip, memory and the
       operand's DBID round trip (DBID out to last operand beat in)
     - ``reduce_home_time`` in ``make test``
   * - Clock
     - 360 MHz at the slow corner
     - ``make synth``

Protocol models
---------------

The message protocol and the directory pipeline are model-checked with Murphi models
(``make model``). What they check, what they leave out, the decisions their writing
settled and the directed tests taken from their counterexamples are given in the
protocol models document.
