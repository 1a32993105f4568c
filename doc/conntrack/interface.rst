Connection tracker interface specification
==========================================

The connection tracker keeps one entry per connection of 16 isolated tenants in a table of two hashed ways and a small stash. Each packet key that enters on the key port is looked up, may create a connection or advance its TCP state, and gets one result on the result port, in key order. Connections that age out or are flushed leave as events on the event port. Software reads and writes connections through a mailbox and sets the block up over AXI4-Lite. The tracker is usable alone, and it shares no state with the classification engine.

This document states what is seen at the ports and registers. The pipeline and its units are described in the design description (doc/conntrack/design.rst). Two variants are built from one source:

.. list-table::
   :header-rows: 1

   * - Item
     - V4
     - V6
   * - Address width
     - 32
     - 128
   * - Canonical key width
     - 108
     - 300
   * - Key ``tdata`` width
     - 136
     - 328
   * - Event ``tdata`` width
     - 120
     - 312
   * - Default ``ROWS_PER_WAY``
     - 8192
     - 4096
   * - Connections at the default size
     - 65,568
     - 32,800
   * - Secret key words per way
     - 5
     - 11

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``ROWS_PER_WAY``
     - 8192 (V4), 4096 (V6)
     - Rows in each of the two ways, a power of two from 1024 to 65536

Each row holds 4 connections, and the stash 32 more, so the table holds ``8 * ROWS_PER_WAY + 32`` connections.

Ports
-----

Every port is synchronous to ``clk``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock, 450 MHz
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``key_tvalid``, ``key_tready``, ``key_tdata``
     - in, out, in
     - 1, 1, 136 or 328
     - Packet keys (AXI4-Stream)
   * - ``result_tvalid``, ``result_tready``, ``result_tdata``
     - out, in, out
     - 1, 1, 32
     - Results, one per key, in key order (AXI4-Stream)
   * - ``event_tvalid``, ``event_tready``, ``event_tdata``
     - out, in, out
     - 1, 1, 120 or 312
     - Removed connections (AXI4-Stream)
   * - ``s_axil_*``
     - 
     - 12-bit address, 32-bit data
     - Registers and mailbox (AXI4-Lite, ``awaddr``, ``awvalid``, ``awready``, ``wdata``, ``wstrb``, ``wvalid``, ``wready``, ``bresp``, ``bvalid``, ``bready``, ``araddr``, ``arvalid``, ``arready``, ``rdata``, ``rresp``, ``rvalid``, ``rready``)

Fields are listed from the least significant bit. Bits above the last field are ignored on input and 0 on output.

Key word (``key_tdata``):

.. list-table::
   :header-rows: 1

   * - Field
     - Bits (V4)
     - Bits (V6)
     - Meaning
   * - ``tenant``
     - 3:0
     - 3:0
     - Tenant 0 to 15
   * - ``src_addr``
     - 35:4
     - 131:4
     - Source address
   * - ``dst_addr``
     - 67:36
     - 259:132
     - Destination address
   * - ``src_port``
     - 83:68
     - 275:260
     - Source port
   * - ``dst_port``
     - 99:84
     - 291:276
     - Destination port
   * - ``protocol``
     - 107:100
     - 299:292
     - IP protocol, 6 is TCP
   * - ``tcp_flags``
     - 115:108
     - 307:300
     - TCP flags, FIN bit 0, SYN bit 1, RST bit 2, ACK bit 4, others ignored
   * - ``create``
     - 116
     - 308
     - Create a connection if none exists and the packet may open one
   * - ``tag``
     - 132:117
     - 324:309
     - Returned in the result

Result word (``result_tdata``):

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``state``
     - 3:0
     - State of the connection after the key, or 15 (``NONE``) where no connection answered
   * - ``reply``
     - 4
     - 1 when the packet went in the reply direction of its connection, 0 otherwise
   * - ``status``
     - 7:5
     - ``HIT`` 0, ``NEW`` 1, ``MISS`` 2, ``INVALID`` 3, ``FULL`` 4, ``LIMIT`` 5
   * - ``tenant``
     - 11:8
     - Tenant of the key
   * - ``tag``
     - 27:12
     - Tag of the key

Event word (``event_tdata``):

.. list-table::
   :header-rows: 1

   * - Field
     - Bits (V4)
     - Bits (V6)
     - Meaning
   * - ``src_addr``
     - 31:0
     - 127:0
     - Address of the originator, the endpoint that opened the connection
   * - ``dst_addr``
     - 63:32
     - 255:128
     - Address of its peer
   * - ``src_port``
     - 79:64
     - 271:256
     - Port of the originator
   * - ``dst_port``
     - 95:80
     - 287:272
     - Port of the peer
   * - ``protocol``
     - 103:96
     - 295:288
     - IP protocol
   * - ``tenant``
     - 107:104
     - 299:296
     - Tenant
   * - ``state``
     - 111:108
     - 303:300
     - Last state of the connection
   * - ``cause``
     - 113:112
     - 305:304
     - ``AGED`` 0, ``FLUSHED`` 1, ``REPLACED`` 2

Reset
-----

``rst_n`` asserts asynchronously. Its release is synchronized, and the block leaves reset on the second rising edge of ``clk`` after ``rst_n`` goes high. While the block is in reset ``key_tready``, ``result_tvalid``, ``event_tvalid``, ``awready``, ``wready``, ``arready``, ``bvalid`` and ``rvalid`` are low.

A reset discards all work in progress: keys in flight, results and events not yet sent, and a pending mailbox command. Every register returns to its reset value, so the tracker is disabled and the secret keys are 0. The block has a single clock domain, so a reset always resets the whole block.

After reset the tracker clears every row of both ways and empties the stash. ``STATUS.CLEAR_BUSY`` is 1 until the clear is done, at most ``ROWS_PER_WAY / 4 + 16`` cycles after reset ends. AXI4-Lite accepts accesses from the first cycle after reset ends. While the clear runs ``key_tready`` stays low, and a write of ``MBOX_COMMAND`` or of ``CTRL.ENABLE`` = 1 is refused with SLVERR. Software then writes the secret keys and the other settings and sets ``CTRL.ENABLE``. ``key_tready`` is low whenever ``ENABLE`` is 0.

Connections
-----------

Canonical key and direction
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both directions of a connection map to one entry. Each endpoint is the pair of address and port, compared as one unsigned number with the address in the upper bits. The canonical key orders the two endpoints so that the lower one comes first:

.. list-table::
   :header-rows: 1

   * - Field, from the most significant bit
     - Width (V4)
     - Width (V6)
   * - ``tenant``
     - 4
     - 4
   * - ``protocol``
     - 8
     - 8
   * - ``lo_addr``, ``lo_port``
     - 32, 16
     - 128, 16
   * - ``hi_addr``, ``hi_port``
     - 32, 16
     - 128, 16

The key's source endpoint is the low one when it is less than or equal to the destination endpoint, so a packet whose two endpoints are equal always has its source as the low endpoint. Every entry records which endpoint opened the connection (the originator). A packet goes in the original direction when its source endpoint is the originator, and in the reply direction otherwise. The result's ``reply`` bit gives the direction, and an event names the originator as its source.

A key only ever matches an entry of its own tenant, since the tenant is part of the canonical key. Only ``protocol`` 6 is TCP. Every other protocol, including those without ports, is tracked by its addresses, ports and protocol as given.

Hash and rows
~~~~~~~~~~~~~

Each way w has a secret key of ``HASH_KEY_WORDS`` words (5 in V4, 11 in V6) in ``HASH_KEYw[0..]``. The secret key is the bit string k[0], k[1], ... in which k[0] is bit 31 of word 0 and k[32] is bit 31 of word 1. The canonical key is the bit string d[0] to d[N-1], N = 108 or 300, with d[0] its most significant bit (the top bit of ``tenant``). The hash of way w is the 32-bit Toeplitz hash

  h = XOR of W(i) over every i with d[i] = 1, where W(i) is the 32-bit number k[i] k[i+1] ... k[i+31], k[i] its most significant bit.

The connection's candidate row in way w is ``h mod ROWS_PER_WAY``. The low two bits of the row select one of the way's four banks. A testbench computes rows by the same rule to build collisions.

Placement
~~~~~~~~~

A connection lives in exactly one place: a slot of its row in way 0, a slot of its row in way 1, or one of the 32 stash entries. A create (a key or a mailbox ``INSERT`` that makes a new connection) takes, in this order:

1. the entry of a dead connection with the same canonical key, in place (see `Dead entries`_),
2. the lowest free slot of its way-0 row,
3. the lowest free slot of its way-1 row,
4. a free stash entry, if its tenant holds fewer than two charged stash entries,

and otherwise gets ``FULL``. A slot or stash entry is free when it holds no connection. Dead connections of other keys occupy their slots until they are removed.

Each stash entry is charged to the tenant whose create placed a connection there. A tenant may hold at most two charged entries. The stash has 32 entries, so a tenant below two always finds one free. The cuckoo engine moves stash entries into the table in the background. A move takes a stash connection E into a free slot of one of its rows, or swaps it with a connection V of one of its rows, and V then takes E's stash entry and its charge. The engine serves the charged tenants round robin, one move at a time, and ends a walk on a free slot or after ``MAX_WALK`` moves. A stash entry whose last walk ended after ``MAX_WALK`` moves is walked again only while every occupied stash entry is such an entry. A move never changes a connection's state, stamp or tenant count. By taking a free slot it can turn a later ``NEW`` into ``FULL``, and by freeing a stash entry a later ``FULL`` into ``NEW``. A move that meets a dead connection removes it, with its event.

Statuses
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Status
     - When
     - ``state``, ``reply``
   * - ``HIT``
     - A live connection of the key exists and the packet is valid in its state. The state advances and the connection's stamp becomes the key's tick.
     - New state, direction
   * - ``INVALID``
     - A live connection exists and the TCP table gives ``INVALID``, which changes nothing. Also a key with ``create`` set, no live connection and a TCP packet that may not open one, which creates nothing.
     - Unchanged state and direction, or 15 and 0 without a connection
   * - ``NEW``
     - No live connection, ``create`` set, the packet may open a connection, and it was created
     - Opening state, 0
   * - ``MISS``
     - No live connection and ``create`` clear
     - 15, 0
   * - ``LIMIT``
     - A create that needs a new entry while the tenant's connection count is at or above its ``LIMIT``
     - 15, 0
   * - ``FULL``
     - A create below the limit that finds no place by the placement order
     - 15, 0

A packet may open a connection when it is a TCP packet of class ``SYN`` (SYN without ACK and without RST), which opens it in ``SYN_SENT``, or a packet of any other protocol, which opens it in ``UNREPLIED``. The packet's source becomes the originator. A create that reuses a dead connection's entry in place does not change the count, so ``LIMIT`` is never returned for it. ``LIMIT`` is checked before ``FULL``.

TCP states
~~~~~~~~~~

The TCP packet class is taken from the flags in this order: ``RST`` if RST is set, else ``SYNACK`` if SYN and ACK are set, else ``SYN`` if SYN is set, else ``FIN`` if FIN is set, else ``ACK`` if ACK is set, else ``NONE``. The next state follows from the present state, the class and the direction (O original, R reply). A dash is ``INVALID``.

.. list-table::
   :header-rows: 1

   * - State (code)
     - RST
     - SYNACK O
     - SYNACK R
     - SYN O
     - SYN R
     - FIN O
     - FIN R
     - ACK O
     - ACK R
     - NONE
   * - ``SYN_SENT`` (0)
     - ``CLOSE``
     - 
     - ``SYN_RECV``
     - ``SYN_SENT``
     - 
     - 
     - 
     - 
     - 
     - 
   * - ``SYN_RECV`` (1)
     - ``CLOSE``
     - 
     - ``SYN_RECV``
     - 
     - 
     - ``FIN_WAIT``
     - 
     - ``ESTABLISHED``
     - 
     - 
   * - ``ESTABLISHED`` (2)
     - ``CLOSE``
     - 
     - 
     - 
     - 
     - ``FIN_WAIT``
     - ``CLOSE_WAIT``
     - ``ESTABLISHED``
     - ``ESTABLISHED``
     - 
   * - ``FIN_WAIT`` (3)
     - ``CLOSE``
     - 
     - 
     - 
     - 
     - ``FIN_WAIT``
     - ``LAST_ACK``
     - ``FIN_WAIT``
     - ``FIN_WAIT``
     - 
   * - ``CLOSE_WAIT`` (4)
     - ``CLOSE``
     - 
     - 
     - 
     - 
     - ``LAST_ACK``
     - ``CLOSE_WAIT``
     - ``CLOSE_WAIT``
     - ``CLOSE_WAIT``
     - 
   * - ``LAST_ACK`` (5)
     - ``CLOSE``
     - 
     - 
     - 
     - 
     - ``LAST_ACK``
     - ``LAST_ACK``
     - ``TIME_WAIT``
     - ``TIME_WAIT``
     - 
   * - ``TIME_WAIT`` (6)
     - ``CLOSE``
     - 
     - 
     - ``SYN_SENT``
     - 
     - ``TIME_WAIT``
     - ``TIME_WAIT``
     - ``TIME_WAIT``
     - ``TIME_WAIT``
     - 
   * - ``CLOSE`` (7)
     - ``CLOSE``
     - 
     - 
     - ``SYN_SENT``
     - 
     - 
     - 
     - 
     - 
     - 

A ``SYN`` in the original direction in ``TIME_WAIT`` or ``CLOSE`` reopens the connection in place, with the same originator. Other protocols have two states: ``UNREPLIED`` (8), which a packet in the original direction keeps and a packet in the reply direction turns into ``REPLIED`` (9), and ``REPLIED``, which every packet keeps. Their packets are never ``INVALID``. The flags of other protocols are ignored, and so is ``create`` when a live connection exists.

A key writes its connection only when something changes: a new state, a stamp older than the key's tick, or a create. An ``INVALID`` packet changes neither state nor stamp.

Aging
-----

A tick counter of 16 bits advances once every ``TICK_CYCLES`` cycles while ``ENABLE`` is 1. A prescaler counts the enabled cycles, and the tick increments in the cycle after an enabled cycle in which the prescaler is ``TICK_CYCLES - 1``, when the prescaler returns to 0. A step that falls due as ``ENABLE`` falls waits until ``ENABLE`` is 1 again. Both are 0 after reset, both hold while ``ENABLE`` is 0, and a write of ``TICK_CYCLES`` returns the prescaler to 0. ``TICK`` reads the counter.

Each connection holds the tick of its last ``HIT`` or of its creation (its stamp), and each state s has a timeout ``TIMEOUT[s]`` in ticks, at most 32,767. A connection is expired when ``(tick - stamp) mod 65536`` is greater than the timeout of its state. Every operation judges expiry with one tick, the value of the counter in the cycle the operation issues into the pipeline. For a key that is a tick between the tick in the cycle of its handshake on the key port and the tick in the cycle its result becomes valid, both included. A connection idle for at most its timeout is therefore never removed, and one idle for more than its timeout plus one tick is never ``HIT`` when the tick does not advance more than once while the key is in flight. A change of ``TIMEOUT`` applies at once to every connection, including dead connections that the scanner has not yet removed, which a raise can bring back to life.

Dead entries
~~~~~~~~~~~~

A connection is dead when it is expired or when its flush epoch is not its tenant's current epoch (see `Flush`_). Keys and mailbox ``LOOKUP`` treat dead connections as absent. A dead connection stays in its place, still counted against its tenant's limit, until one of these removes it:

- the scanner, which removes it with an ``AGED`` or ``FLUSHED`` event,
- a move that meets it, with the same events,
- a create for its canonical key, which reuses its entry in place with a ``REPLACED`` event for the old connection,
- a mailbox ``DELETE``, without an event.

So a canonical key never has more than one entry, live or dead, and a timeout raise can never bring back a second live entry for a key. The cause of an event for a connection that is both expired and of an old epoch is ``FLUSHED``.

Scanner
~~~~~~~

While ``ENABLE`` is 1 and the clear is done, the scanner walks the rows in order, one ``SCAN`` operation per row index r from 0 to ``ROWS_PER_WAY - 1`` and then again from 0. A ``SCAN`` of row r examines row r of way 0, row r of way 1 and stash entry ``r mod 32``, and removes every dead connection it finds there, each with its event. One walk over every row index is a scan pass, and a pass covers the whole table and the stash. The scanner issues a ``SCAN`` no sooner than ``SCAN_GAP`` cycles after the previous one, and no later than ``SCAN_GAP + 4 * MAINT_GAP + 32`` cycles after it. A dead connection stays where it is until it is removed, so every connection is removed within one scan pass of becoming dead.

A stamp must not wrap while its connection is in the table, so a pass must end within 16,384 ticks. A write of ``TICK_CYCLES``, ``SCAN_GAP`` or ``MAINT_GAP`` is refused with SLVERR when the new settings would break

  ``ROWS_PER_WAY * (SCAN_GAP + 4 * MAINT_GAP + 32) <= 16384 * TICK_CYCLES``.

The longest time an expired connection can then stay in the table is its timeout, plus 16,384 ticks, which is less than 65,536 ticks.

Flush
~~~~~

Each tenant has a one-bit flush epoch, and each connection stores the epoch of its tenant at its creation. The mailbox command ``FLUSH`` toggles the tenant's epoch when it issues, so every connection of the tenant is dead at once for every later operation, wherever it sits. ``FLUSH_PENDING[t]`` is set at the same time and cleared when the scanner has completed a full pass that began after the flush, at which point every connection of the old epoch has been removed. A ``FLUSH`` of a tenant whose ``FLUSH_PENDING`` bit is set is refused with SLVERR, because a second toggle would bring the old connections back. Flushed connections count against the tenant's limit until they are removed. The scanner runs only while ``ENABLE`` is 1, so a flush does not complete while the tracker is disabled.

Events
~~~~~~

Every removal of a connection by the scanner, a move or a create makes one event with the connection's tenant, its 5-tuple with the originator as source, its last state and the cause. Events leave in the order of the operations that made them, and those of one ``SCAN`` in the order way-0 slots 0 to 3, way-1 slots 0 to 3, stash entry. Up to 16 events wait for the event port. An event that finds 16 events waiting is dropped and counted in ``EVENTS_DROPPED``, and the removal happens all the same, so aging never waits for software. ``EVENTS_SENT`` counts the events that left on the port. Every removal except a ``DELETE`` appears in exactly one of the two counts.

Keys, results and order
-----------------------

Every key and mailbox command, and every move and scan, is an operation in one issue order. Each operation sees the table as the operations before it in that order left it, and none after it, so the tracker behaves as if operations ran one at a time in issue order. Keys issue in the order they were taken on the key port, so their results leave in that order. A mailbox command takes effect between two keys, and its place among keys in flight is free. A key and the operations of the cuckoo engine and the scanner are ordered freely, but those only remove dead connections and move live ones.

The key port takes one key per cycle. ``key_tready`` is low while ``ENABLE`` is 0, while the clear runs, and while the block's internal queue is full. Result backpressure stops new keys from issuing and never drops a result.

When keys wait, the maintenance operations (mailbox commands, moves and scans) take at most one issue slot in every ``MAINT_GAP`` consecutive cycles, shared round robin among the three. When no key waits they take any slot.

Performance
~~~~~~~~~~~

The targets below are measured by the top-level tests at the default register settings unless a line says otherwise.

- Idle latency, from the handshake of a key to its result becoming valid, is at most 20 cycles.
- One TCP flow offered every cycle gets at least 0.90 keys per cycle.
- With the table 85% full, 5% of keys creating, both directions and the scanner at its default pace, at least 0.70 keys per cycle over 100,000 cycles.
- Capacity: random creates of new connections over the 16 tenants into an empty table meet the first ``FULL`` at a load of at least 0.95 of the connections the table holds. The target is measured with creates offered back to back, one per cycle.
- A tenant creating at full rate past its limit and its stash cap causes no ``FULL`` or ``LIMIT`` for another tenant below its limit while the table is below 0.95 load.
- Aging as stated in `Aging`_: no ``HIT`` past the timeout plus one tick, no removal within the timeout, and every expired connection removed within one scan pass.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Two packets of one connection in consecutive cycles
     - The second sees the state and stamp the first left.
   * - Two SYNs of a new connection in consecutive cycles, create set
     - The first is ``NEW`` in ``SYN_SENT``, the second ``HIT`` in ``SYN_SENT``. With the tenant one below its limit the second is still ``HIT``.
   * - Two creates of one tenant in consecutive cycles whose rows are full
     - Each takes its own stash entry while the tenant holds fewer than two charged entries, otherwise ``FULL``.
   * - A key and a move of its connection
     - The key sees the connection wherever the move has put it, with the same state.
   * - A key and the scanner's removal of its dead connection
     - The key finds no live connection either way. A create for it reuses the entry with ``REPLACED`` if it comes first, and otherwise is placed by the placement order after an ``AGED`` or ``FLUSHED`` event.
   * - A ``FLUSH`` and keys of the tenant in flight
     - Keys that issue before the ``FLUSH`` see the old epoch, later keys the new one. Where the ``FLUSH`` falls among keys in flight is free.
   * - A register write and keys in flight
     - Keys taken on the key port after the write response see the new value. Keys already in flight may see either.
   * - Lowering a ``LIMIT`` below a tenant's count
     - Nothing is removed. Creates get ``LIMIT`` until the count is below the limit.
   * - A read of ``COUNT`` or a counter while keys flow
     - The value at some cycle between the read request and the read response.

Mailbox
-------

Software writes a connection key into ``MBOX_TENANT``, ``MBOX_PORTS``, ``MBOX_SRC_ADDR`` and ``MBOX_DST_ADDR``, then a command into ``MBOX_COMMAND``. The write sets ``MBOX_STATUS.PENDING``, and the command runs as an operation in the issue order. When it completes, ``PENDING`` falls and ``MBOX_STATUS`` holds its status, state and direction. Software polls ``MBOX_STATUS``. While ``PENDING`` is 1 the other fields still hold the previous command's outcome. A write of ``MBOX_COMMAND`` or of a mailbox key register while ``PENDING`` is 1 is refused with SLVERR. The mailbox key's source is the originator for ``INSERT`` and gives the direction for ``LOOKUP``.

.. list-table::
   :header-rows: 1

   * - Command (code)
     - Action
     - Status
   * - ``LOOKUP`` (0)
     - Reads the key's live connection without changing it
     - ``HIT`` with state and direction, or ``MISS``
   * - ``INSERT`` (1)
     - Creates the connection in ``MBOX_COMMAND.STATE`` with the key's source as originator and the stamp of its tick, by the placement order. If a live connection exists its state and stamp are overwritten and its originator is kept.
     - ``NEW``, ``HIT`` for an overwrite, ``LIMIT`` or ``FULL``
   * - ``DELETE`` (2)
     - Removes the key's connection, live or dead, without an event
     - ``HIT`` if it was live, ``MISS`` otherwise
   * - ``FLUSH`` (3)
     - Toggles the flush epoch of ``MBOX_TENANT.TENANT``
     - ``HIT``

``MBOX_STATUS.STATE`` and ``REPLY`` follow the rule for key results: for ``HIT`` the connection's state after the command (for ``DELETE`` its last state) and the mailbox key's direction, for ``NEW`` the inserted state and 0, otherwise 15 and 0. A ``FLUSH`` gives 15 and 0. An ``INSERT`` state must suit the protocol: 0 to 7 for TCP, 8 or 9 for other protocols. Other states are refused with SLVERR. Mailbox commands run while ``ENABLE`` is 0 as well, once the clear is done.

Registers
---------

Registers are 32 bits wide at word-aligned byte addresses. Only full-word writes are accepted. Reserved bits are ignored on write and read as 0. The block takes one write and one read at a time, and the write address and data may arrive in either order. A write takes effect in the cycle after ``bvalid`` rises for its response. A write with ``wstrb`` other than 0xF, a write to a read-only register, a write that breaks a rule below, and any access to an unused or unaligned address get SLVERR. A refused write changes nothing, and a refused read returns 0.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x50435401
     - Block identifier
   * - 0x004
     - ``CONFIG``
     - RO
     - 
     - ``ROWS_PER_WAY`` [16:0], ``V6`` [31]
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - ``ENABLE`` [0]
   * - 0x00C
     - ``STATUS``
     - RO
     - 
     - ``CLEAR_BUSY`` [0], ``MAILBOX_PENDING`` [1]
   * - 0x010
     - ``TICK_CYCLES``
     - RW
     - 4,500,000
     - Cycles per tick [23:0], at least 1
   * - 0x014
     - ``TICK``
     - RO
     - 0
     - Current tick [15:0]
   * - 0x018
     - ``SCAN_GAP``
     - RW
     - 16
     - Least cycles between two scans [15:0], at least 1
   * - 0x01C
     - ``MAINT_GAP``
     - RW
     - 4
     - Maintenance share [4:0], 2 to 16
   * - 0x020
     - ``MAX_WALK``
     - RW
     - 32
     - Moves per walk [7:0], at least 1
   * - 0x024
     - ``FLUSH_PENDING``
     - RO
     - 0
     - One bit per tenant [15:0]
   * - 0x028
     - ``EPOCHS``
     - RO
     - 0
     - Flush epoch per tenant [15:0]
   * - 0x02C
     - ``STASH_USED``
     - RO
     - 0
     - Occupied stash entries [5:0]
   * - 0x030
     - ``EVENTS_SENT``
     - RO
     - 0
     - Events sent, wrapping [31:0]
   * - 0x034
     - ``EVENTS_DROPPED``
     - RO
     - 0
     - Events dropped, wrapping [31:0]
   * - 0x038
     - ``MOVES``
     - RO
     - 0
     - Moves that committed a change (a connection placed or swapped, or a dead one removed), wrapping [31:0]
   * - 0x03C
     - ``WALK_LIMITS``
     - RO
     - 0
     - Walks ended by ``MAX_WALK``, wrapping [31:0]
   * - 0x040
     - ``SCAN_PASSES``
     - RO
     - 0
     - Completed scan passes, wrapping [31:0]
   * - 0x080 + 4 s
     - ``TIMEOUT[s]``
     - RW
     - see below
     - Timeout of state s (0 to 9) in ticks [14:0]
   * - 0x0C0 + 4 t
     - ``STASH_CHARGE[t]``
     - RO
     - 0
     - Charged stash entries of tenant t [1:0]
   * - 0x100 + 4 i
     - ``HASH_KEY0[i]``
     - RW
     - 0
     - Secret key word i of way 0, i below 5 (V4) or 11 (V6)
   * - 0x140 + 4 i
     - ``HASH_KEY1[i]``
     - RW
     - 0
     - Secret key word i of way 1
   * - 0x180 + 4 t
     - ``LIMIT[t]``
     - RW
     - capacity
     - Connection limit of tenant t [19:0], at most the capacity ``8 * ROWS_PER_WAY + 32``
   * - 0x1C0 + 4 t
     - ``COUNT[t]``
     - RO
     - 0
     - Connections of tenant t in the table, live or dead [19:0]
   * - 0x200
     - ``MBOX_TENANT``
     - RW
     - 0
     - ``TENANT`` [3:0], ``PROTOCOL`` [15:8]
   * - 0x204
     - ``MBOX_PORTS``
     - RW
     - 0
     - ``DST_PORT`` [15:0], ``SRC_PORT`` [31:16]
   * - 0x210 + 4 i
     - ``MBOX_SRC_ADDR[i]``
     - RW
     - 0
     - Source address bits 32 i + 31 to 32 i, i = 0 in V4, 0 to 3 in V6
   * - 0x220 + 4 i
     - ``MBOX_DST_ADDR[i]``
     - RW
     - 0
     - Destination address, as the source
   * - 0x230
     - ``MBOX_COMMAND``
     - RW
     - 0
     - ``COMMAND`` [1:0], ``STATE`` [7:4], a write starts the command
   * - 0x234
     - ``MBOX_STATUS``
     - RO
     - 0
     - ``PENDING`` [0], ``STATUS`` [6:4], ``REPLY`` [7], ``STATE`` [11:8]
   * - 0x400 + 0x40 k + 4 t
     - ``RESULTS[k][t]``
     - RO
     - 0
     - Results of status k (0 ``HIT`` to 5 ``LIMIT``) for tenant t, keys only, wrapping [31:0]

Timeouts after reset, in ticks of 10 ms at the default ``TICK_CYCLES``: ``SYN_SENT`` 12,000, ``SYN_RECV`` 6,000, ``ESTABLISHED`` 32,767, ``FIN_WAIT`` 12,000, ``CLOSE_WAIT`` 6,000, ``LAST_ACK`` 3,000, ``TIME_WAIT`` 12,000, ``CLOSE`` 1,000, ``UNREPLIED`` 3,000, ``REPLIED`` 18,000.

Write rules, each refused with SLVERR:

- ``CTRL``: ``ENABLE`` = 1 while ``CLEAR_BUSY`` is 1.
- ``TICK_CYCLES`` of 0, ``SCAN_GAP`` of 0, ``MAINT_GAP`` outside 2 to 16, or any of the three when the new settings break the scan rule of `Scanner`_.
- ``MAX_WALK`` of 0.
- ``TIMEOUT[s]`` with any bit above bit 14 set.
- ``LIMIT[t]`` above the capacity.
- ``HASH_KEY0`` or ``HASH_KEY1`` while ``ENABLE`` is 1, while ``CLEAR_BUSY`` or ``PENDING`` is 1, or while any ``COUNT`` is not 0. A key taken before ``ENABLE`` fell can still create a connection, so software writes the secret keys only after it has received the result of every key it sent.
- A mailbox key register or ``MBOX_COMMAND`` while ``PENDING`` is 1, ``MBOX_COMMAND`` while ``CLEAR_BUSY`` is 1, an ``INSERT`` whose state does not suit the protocol, and a ``FLUSH`` of a tenant whose ``FLUSH_PENDING`` bit is set.

Register writes take effect for every key taken on the key port after the write response. Lowering a limit below a tenant's count removes nothing.
