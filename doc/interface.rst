======================================
Louiseville-HN interface specification
======================================

Louiseville-HN is one home-node slice of a 32-cluster server processor. The chip has 16 slices, and each is the point of coherence and serialization for a hashed sixteenth of physical memory. The 32 cluster L2 caches (the agents) reach the slice over a credited four-channel protocol (request, snoop, response, data), DMA masters reach it over an AXI4 slave port, and memory sits behind an AXI4 master port. Software configures it over APB.

The slice keeps an inclusive snoop filter of 4,096 sets by 16 ways with a precise 32-bit presence vector per entry. This is the full-map directory of Parallel Computer Organization and Design (Dubois, Annavaram, Stenström), section 5.5.2, kept only for cached lines, which is the sparse organization discussed in section 5.5.3. Every line has at most one active transaction in the slice. Later transactions on the line wait in arrival order, which plays the part of the busy bit of section 5.5.2, and the transient states live in the 128 transaction trackers.

This document gives what is seen at the ports and registers. It is written so that the reference model and the tests can be built from it alone. The microarchitecture is in the design description.

Clock, reset and parameters
===========================

There is one clock, ``clk``, at 333 MHz (3.0 ns), and one synchronous active-low reset, ``rst_n``. Every port is sampled and driven on the rising edge of ``clk``. There is no clock crossing in the slice. Reset is described in `Reset`_.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Parameter
     - Default
     - Meaning
   * - FILTER_SETS
     - 4096
     - Filter sets, a power of two. 4,096 gives 65,536 entries (make synth). The layout build uses 256.
   * - NUM_TRACKERS
     - 128
     - Transaction trackers. The last four are reserved for back-invalidations.
   * - NUM_AGENTS
     - 32
     - Caching agents, at most 32. Agents from NUM_AGENTS to 31 are never enabled.
   * - S_AXI_ID_W
     - 8
     - ID width of the I/O-coherent slave port.

Ports
=====

All ports are flat. The flit types are packed structures of the package, and their layouts are in `Flit formats`_. Input and output are seen from the slice.

.. list-table::
   :header-rows: 1
   :widths: 24 7 12 57

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``req_valid``
     - in
     - 1
     - A request flit is present. There is no ready. An agent sends only with a request credit or a credit grant.
   * - ``req_flit``
     - in
     - 73
     - Request flit (lhn_req_flit_t).
   * - ``req_crd_valid``
     - out
     - 1
     - One request credit returns to ``req_crd_agent`` this cycle.
   * - ``req_crd_agent``
     - out
     - 5
     - Agent that receives the credit.
   * - ``snp_valid``
     - out
     - 1
     - A snoop flit is sent. Asserted only when the SNP link-credit count is above zero.
   * - ``snp_flit``
     - out
     - 71
     - Snoop flit (lhn_snp_flit_t).
   * - ``snp_lcrd``
     - in
     - 1
     - One SNP link credit returns from the mesh.
   * - ``rsp_out_valid``
     - out
     - 1
     - A home response flit is sent, with an RSP link credit.
   * - ``rsp_out_flit``
     - out
     - 27
     - Home response flit (lhn_rsp_flit_t).
   * - ``rsp_out_lcrd``
     - in
     - 1
     - One RSP link credit returns.
   * - ``dat_out_valid``
     - out
     - 1
     - A data flit is sent, with a DAT link credit.
   * - ``dat_out_flit``
     - out
     - 289
     - Data flit (lhn_dat_flit_t), CompData only.
   * - ``dat_out_lcrd``
     - in
     - 1
     - One DAT link credit returns.
   * - ``rsp_in_valid``
     - in
     - 1
     - An agent response flit arrives. No backpressure: the slice takes it in that cycle.
   * - ``rsp_in_flit``
     - in
     - 18
     - Agent response flit (lhn_rspi_flit_t).
   * - ``dat_in_valid``
     - in
     - 1
     - A data flit arrives (SnpRespData or WriteData). No backpressure.
   * - ``dat_in_flit``
     - in
     - 289
     - Data flit (lhn_dat_flit_t).
   * - ``m_axi_aw*``
     - out/in
     - see `Memory port`_
     - AXI4 write address: ``awid`` (7), ``awaddr`` (48), ``awlen`` (8), ``awsize`` (3), ``awburst`` (2), ``awcache`` (4), ``awprot`` (3), ``awvalid``, ``awready`` (in).
   * - ``m_axi_w*``
     - out/in
     - see `Memory port`_
     - ``wdata`` (256), ``wstrb`` (32), ``wlast``, ``wuser`` (4, poison), ``wvalid``, ``wready`` (in).
   * - ``m_axi_b*``
     - in/out
     - see `Memory port`_
     - ``bid`` (7), ``bresp`` (2), ``bvalid`` (in), ``bready`` (out).
   * - ``m_axi_ar*``
     - out/in
     - see `Memory port`_
     - ``arid`` (7), ``araddr`` (48), ``arlen`` (8), ``arsize`` (3), ``arburst`` (2), ``arcache`` (4), ``arprot`` (3), ``arvalid``, ``arready`` (in).
   * - ``m_axi_r*``
     - in/out
     - see `Memory port`_
     - ``rid`` (7), ``rdata`` (256), ``rresp`` (2), ``rlast``, ``ruser`` (4, poison), ``rvalid`` (in), ``rready`` (out).
   * - ``s_axi_aw*``
     - in/out
     - see `I/O-coherent port`_
     - ``awid`` (S_AXI_ID_W), ``awaddr`` (48), ``awlen`` (8), ``awsize`` (3), ``awburst`` (2), ``awlock``, ``awcache`` (4), ``awprot`` (3), ``awvalid`` (in), ``awready`` (out).
   * - ``s_axi_w*``
     - in/out
     - see `I/O-coherent port`_
     - ``wdata`` (256), ``wstrb`` (32), ``wlast``, ``wvalid`` (in), ``wready`` (out).
   * - ``s_axi_b*``
     - out/in
     - see `I/O-coherent port`_
     - ``bid`` (S_AXI_ID_W), ``bresp`` (2), ``bvalid`` (out), ``bready`` (in).
   * - ``s_axi_ar*``
     - in/out
     - see `I/O-coherent port`_
     - ``arid`` (S_AXI_ID_W), ``araddr`` (48), ``arlen`` (8), ``arsize`` (3), ``arburst`` (2), ``arlock``, ``arcache`` (4), ``arprot`` (3), ``arvalid`` (in), ``arready`` (out).
   * - ``s_axi_r*``
     - out/in
     - see `I/O-coherent port`_
     - ``rid`` (S_AXI_ID_W), ``rdata`` (256), ``rresp`` (2), ``rlast``, ``rvalid`` (out), ``rready`` (in).
   * - ``paddr``
     - in
     - 12
     - APB4 address (byte offset of a 32-bit register).
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control.
   * - ``pwdata``
     - in
     - 32
     - Write data.
   * - ``pstrb``
     - in
     - 4
     - Write strobes. A write takes effect only when ``pstrb[0]`` is high, and it then writes the whole register. ``pstrb[3:1]`` are ignored.
   * - ``pprot``
     - in
     - 3
     - Ignored.
   * - ``prdata``
     - out
     - 32
     - Read data.
   * - ``pready``
     - out
     - 1
     - Zero wait states once out of reset.
   * - ``pslverr``
     - out
     - 1
     - Unmapped address, or a write to a read-only register.
   * - ``irq``
     - out
     - 1
     - Level interrupt from the error log.

Agent channels
==============

Flit formats
------------

The tables give bit positions in the packed flit, most significant field first. A field that a message does not use is sent as zero and ignored by the receiver. Line addresses are PA[47:6] (42 bits).

Request flit (REQ, agent to home, 73 bits):

.. list-table::
   :header-rows: 1
   :widths: 16 12 8 64

   * - Field
     - Bits
     - Width
     - Meaning
   * - opcode
     - [72:70]
     - 3
     - lhn_req_op_e
   * - src
     - [69:65]
     - 5
     - Requesting agent.
   * - txn
     - [64:57]
     - 8
     - Agent transaction ID, unique among the agent's outstanding requests at this slice. Home messages echo it.
   * - prio
     - [56]
     - 1
     - Class, 1 = high. Used for admission and retry only.
   * - resend
     - [55]
     - 1
     - 1 when the request is sent on a CreditGrant.
   * - addr
     - [54:7]
     - 48
     - Byte address. The line is addr[47:6]. addr[5:0] is used by Atomic only.
   * - atomic_op
     - [6:3]
     - 4
     - lhn_atomic_op_e, Atomic only.
   * - atomic_size
     - [2:0]
     - 3
     - log2 of the operand size in bytes, Atomic only.

Snoop flit (SNP, home to agent, 71 bits):

.. list-table::
   :header-rows: 1
   :widths: 16 12 8 64

   * - Field
     - Bits
     - Width
     - Meaning
   * - opcode
     - [70:68]
     - 3
     - lhn_snp_op_e
   * - tgt
     - [67:63]
     - 5
     - Snooped agent.
   * - htrk
     - [62:56]
     - 7
     - Home tracker. The answer carries it back.
   * - line
     - [55:14]
     - 42
     - Line address.
   * - keep_dirty
     - [13]
     - 1
     - SnpShared and SnpSharedFwd only. Set in MOESI mode.
   * - fwd_agent
     - [12:8]
     - 5
     - Requester, SnpSharedFwd and SnpUniqueFwd only.
   * - fwd_txn
     - [7:0]
     - 8
     - Requester's txn, Fwd snoops only.

Home response flit (RSP out, 27 bits):

.. list-table::
   :header-rows: 1
   :widths: 16 12 8 64

   * - Field
     - Bits
     - Width
     - Meaning
   * - opcode
     - [26:24]
     - 3
     - lhn_rsp_op_e
   * - tgt
     - [23:19]
     - 5
     - Agent.
   * - txn
     - [18:11]
     - 8
     - txn of the request answered. Zero in CreditGrant.
   * - htrk
     - [10:4]
     - 7
     - Tracker. GoWrite names where WriteData goes, and Comp of an Upgrade names where CompAck goes. Zero in Retry, CreditGrant and CompErr.
   * - state
     - [3:1]
     - 3
     - lhn_state_e. Granted state of a Comp (M for an Upgrade, I otherwise).
   * - prio
     - [0]
     - 1
     - Class of a Retry or CreditGrant.

Agent response flit (RSP in, 18 bits):

.. list-table::
   :header-rows: 1
   :widths: 16 12 8 64

   * - Field
     - Bits
     - Width
     - Meaning
   * - opcode
     - [17:16]
     - 2
     - lhn_rspi_op_e
   * - src
     - [15:11]
     - 5
     - Answering agent.
   * - htrk
     - [10:4]
     - 7
     - Tracker of the snoop or of the completion.
   * - state
     - [3:1]
     - 3
     - Final state of the snooped agent (SnpResp, SnpRespFwded).
   * - fwd_dirty
     - [0]
     - 1
     - SnpRespFwded: the forwarded CompData granted M (dirty ownership went to the requester).

Data flit (DAT in and out, 289 bits). A line travels as two flits, idx 0 (bytes 0 to 31) and idx 1 (bytes 32 to 63). Byte *b* of a flit is data[8b+7:8b], and poison bit *w* covers data[64w+63:64w].

.. list-table::
   :header-rows: 1
   :widths: 16 12 8 64

   * - Field
     - Bits
     - Width
     - Meaning
   * - opcode
     - [288:287]
     - 2
     - lhn_dat_op_e
   * - agent
     - [286:282]
     - 5
     - Target going out, source coming in.
   * - txn
     - [281:274]
     - 8
     - CompData and WriteData: txn of the request. Zero in SnpRespData.
   * - htrk
     - [273:267]
     - 7
     - CompData: tracker for CompAck. SnpRespData: the snoop's htrk. WriteData: the GoWrite's htrk.
   * - state
     - [266:264]
     - 3
     - CompData: granted state. SnpRespData: final state of the snooped agent.
   * - dirty
     - [263]
     - 1
     - SnpRespData: the data hands dirty ownership to the home.
   * - fwded
     - [262]
     - 1
     - SnpRespData: the agent also forwarded CompData to the requester.
   * - cancel
     - [261]
     - 1
     - WriteData without valid data (a WriteBack cancelled by a snoop).
   * - idx
     - [260]
     - 1
     - Half of the line.
   * - data
     - [259:4]
     - 256
     - Payload, little-endian.
   * - poison
     - [3:0]
     - 4
     - One bit per 64-bit word.

The two flits of one message are sent in order, idx 0 then idx 1, not necessarily in consecutive cycles. Flits of different messages may interleave, on DAT in and on DAT out. The CompData of an Atomic and the WriteData that carries an atomic operand are single flits (see `Atomic operands`_).

Encodings
---------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Type
     - Values
   * - lhn_req_op_e (3)
     - 0 ReadShared, 1 ReadUnique, 2 Upgrade, 3 WriteBack, 4 Evict, 5 Atomic. 6 and 7 are malformed.
   * - lhn_snp_op_e (3)
     - 0 SnpShared, 1 SnpSharedFwd, 2 SnpUnique, 3 SnpUniqueFwd, 4 SnpData, 5 SnpInvalidate.
   * - lhn_rsp_op_e (3)
     - 0 Comp, 1 GoWrite, 2 Retry, 3 CreditGrant, 4 CompErr.
   * - lhn_rspi_op_e (2)
     - 0 SnpResp, 1 SnpRespFwded, 2 CompAck. 3 is malformed.
   * - lhn_dat_op_e (2)
     - 0 CompData, 1 SnpRespData, 2 WriteData. 3 is malformed, and so is CompData on DAT in.
   * - lhn_state_e (3)
     - 0 I, 1 S, 2 E, 3 M, 4 O.
   * - lhn_atomic_op_e (4)
     - 0 ADD, 1 AND, 2 OR, 3 XOR, 4 SMIN, 5 SMAX, 6 UMIN, 7 UMAX, 8 SWAP, 9 CAS. 10 to 15 are unsupported.
   * - lhn_fstate_e (2)
     - 0 Invalid, 1 Shared, 2 Unique, 3 Owned (filter only).

Credits
-------

SNP out, RSP out and DAT out each have a link-credit counter of 5 bits. The counter is zero after reset, and the mesh hands out its initial credits (at most 31 a channel) by pulsing ``*_lcrd`` once a cycle. The slice sends a flit only when the counter is above zero, and one flit uses one credit, so a CompData uses two. A pulse and a send in the same cycle leave the counter unchanged. RSP in and DAT in have no credits and no backpressure, because the slice has reserved room for every answer it can receive.

Each agent has two request credits at this slice. After reset and the filter sweep the slice returns two credits to every agent that is not out on ``req_crd_valid`` and ``req_crd_agent``, one credit a cycle. A REQ flit uses one credit, except a resend, which uses its grant instead. The slice returns the credit when the request leaves its ingress buffer: when the coherence pipeline takes it, when it gets Retry, when it gets CompErr without a tracker, or when it is dropped as malformed. On an idle slice the credit of a request that the pipeline takes returns in the fifth cycle after its REQ flit.

An agent may have at most four requests outstanding at this slice. A request is outstanding from its REQ flit until the agent has received its last home message (CompData, Comp or CompErr) and, for a WriteBack answered by GoWrite, has sent its WriteData. A retried request stays outstanding until its resend completes. The slice relies on this limit, which sizes its retry counts and resend slots, and does not check it.

Message set
===========

Requests
--------

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Request
     - Use
   * - ReadShared
     - Read a copy. Sent only for a line the agent does not hold. Gets CompData in S or E.
   * - ReadUnique
     - Read with ownership. Sent only for a line the agent does not hold. Gets CompData in E or M.
   * - Upgrade
     - Ownership of a line held in S or O. Gets Comp (state M), or CompData in E or M when the copy was invalidated before the Upgrade was served.
   * - WriteBack
     - Eviction of a line held in M or O. Gets GoWrite, and the agent sends WriteData to htrk. A stale WriteBack gets Comp (state I) instead, and the agent drops its writeback buffer.
   * - Evict
     - Eviction of a line held in S or E. Gets Comp (state I).
   * - Atomic
     - Far atomic on addr (see `Atomic operands`_). Gets GoWrite, the agent sends the operand flit, and the slice returns the old value in one CompData flit with state I. A misaligned or unsupported Atomic gets CompErr.

Snoops
------

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Snoop
     - Meaning
   * - SnpShared
     - The target keeps at most a shared copy. It returns the data when its copy is dirty and may return a clean E copy. With keep_dirty set, a dirty owner stays the owner in O and returns a clean copy.
   * - SnpSharedFwd
     - As SnpShared, and the owner forwards CompData(S) to fwd_agent with fwd_txn.
   * - SnpUnique
     - The target goes to I and returns dirty data.
   * - SnpUniqueFwd
     - The target goes to I and forwards CompData (M if its copy was dirty, E if clean) to fwd_agent.
   * - SnpData
     - The target returns a copy and keeps its state (used by DMA reads).
   * - SnpInvalidate
     - The target goes to I and returns no data.

Agent responses
---------------

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Message
     - Meaning
   * - SnpResp (RSP)
     - Answer without data, with the final state.
   * - SnpRespFwded (RSP)
     - Answer after forwarding CompData, with the final state and fwd_dirty.
   * - SnpRespData (DAT)
     - Answer with the line (two flits), final state, dirty and fwded.
   * - CompAck (RSP)
     - The requester has all flits of its CompData, or its Comp for an Upgrade.
   * - WriteData (DAT)
     - Data after GoWrite. Two flits for a WriteBack, one flit for an Atomic. cancel = 1 when a snoop took the WriteBack's data before the GoWrite arrived.

Home responses
--------------

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Message
     - Meaning
   * - CompData (DAT)
     - The line with the granted state (S, E or M for reads, I for an Atomic). The state O is encoded but never granted by this slice.
   * - Comp (RSP)
     - Completion without data: state M for an Upgrade, state I for an Evict or a stale WriteBack.
   * - GoWrite (RSP)
     - Send the WriteData to tracker htrk.
   * - Retry (RSP)
     - The request with this txn was not accepted. prio gives its class. The agent keeps it until a CreditGrant of that class.
   * - CreditGrant (RSP)
     - One resend of the given class may be sent.
   * - CompErr (RSP)
     - The request failed and changed nothing (a misaligned or unsupported Atomic, or a request refused during agent removal).

Agent rules
-----------

The slice relies on these rules. The agent models of the testbench keep them, and a violation is outside this specification unless `Errors`_ lists it.

* An agent has at most one outstanding request per line at this slice.
* Every snoop is answered, whatever the agent has pending, with the answers in the table below.
* A snoop that finds a WriteBack pending is answered from the writeback buffer with SnpRespData (state I, dirty = 1, no forwarding), except SnpInvalidate, which gets SnpResp (I). In both cases the WriteBack is cancelled: if GoWrite still arrives, the agent sends WriteData (two flits) with cancel = 1. A cancelled WriteBack holds no data, so a later snoop of the line finds the agent in I and gets SnpResp (I).
* CompAck is sent after both flits of a CompData (from the home or forwarded) have arrived, and after Comp for an Upgrade. No CompAck follows an Atomic, a Comp for WriteBack or Evict, or CompErr.
* An agent accepts CompData as the completion of an Upgrade.
* Every eviction is reported: WriteBack for M and O, Evict for S and E. A copy is never dropped silently, though E may become M silently.
* A forwarded CompData carries agent = fwd_agent, txn = fwd_txn and htrk = the snoop's htrk, so that the requester's CompAck reaches the home tracker.

Snoop answers are given below. KD is keep_dirty, "data" means SnpRespData, and "fwd" means CompData forwarded to the requester.

.. list-table::
   :header-rows: 1
   :widths: 14 10 12 14 16 16 18

   * - Snoop
     - I
     - S
     - E
     - M
     - O
     - WriteBack pending
   * - SnpShared
     - SnpResp I
     - SnpResp S
     - SnpResp S, or data S clean
     - KD=1: data O clean. KD=0: data S dirty
     - as M
     - data I dirty
   * - SnpSharedFwd
     - SnpResp I
     - SnpResp S
     - fwd S, SnpRespFwded S
     - KD=1: fwd S, SnpRespFwded O. KD=0: fwd S, data S dirty fwded
     - as M
     - data I dirty, no fwd
   * - SnpUnique
     - SnpResp I
     - SnpResp I
     - SnpResp I, or data I clean
     - data I dirty
     - data I dirty
     - data I dirty
   * - SnpUniqueFwd
     - SnpResp I
     - SnpResp I
     - fwd E, SnpRespFwded I
     - fwd M, SnpRespFwded I fwd_dirty
     - as M
     - data I dirty, no fwd
   * - SnpData
     - SnpResp I
     - SnpResp S
     - SnpResp E, or data E clean
     - data M clean
     - data O clean
     - data I dirty
   * - SnpInvalidate
     - SnpResp I
     - SnpResp I
     - SnpResp I
     - SnpResp I
     - SnpResp I
     - SnpResp I

Atomic operands
---------------

An Atomic names its target with addr[5:0], atomic_op and atomic_size. ADD, AND, OR, XOR, SMIN, SMAX, UMIN, UMAX and SWAP take 1, 2, 4 or 8 bytes (atomic_size 0 to 3). CAS takes 1, 2, 4, 8 or 16 bytes (atomic_size 0 to 4). The target must be naturally aligned (addr[5:0] a multiple of the size). Any other combination gets CompErr.

After GoWrite the agent sends one WriteData flit with idx = addr[5], the half of the line that holds the target. Bytes 0 to 15 of that flit carry the operand, and for CAS bytes 16 to 31 carry the compare value, both little-endian and starting at byte 0 (byte 16) whatever the target offset. Bytes above the operand size are ignored.

The slice computes, little-endian at the operand size: ADD wraps, SMIN and SMAX compare signed, UMIN and UMAX unsigned, SWAP stores the operand, and CAS stores the operand when the target equals the compare value. The old value returns in one CompData flit with idx = addr[5], state I, the old value in bytes 0 to size-1 and zero above. When any 64-bit word holding target bytes is poisoned, the target is not updated and all four poison bits of the CompData flit are set. The same holds when an operand word that the operation reads is poisoned. These are word 0 of the operand flit (words 0 and 1 for a 16-byte CAS), and for CAS also word 2 (words 2 and 3 for 16 bytes), which holds the compare value. The poison of words above them is ignored.

Filter states
=============

A filter entry is a tag word (the line address above the set bits) and a state word (lhn_fword_t, 40 bits):

.. list-table::
   :header-rows: 1
   :widths: 16 12 8 64

   * - Field
     - Bits
     - Width
     - Meaning
   * - evicting
     - [39]
     - 1
     - The entry is a victim waiting for its back-invalidation.
   * - fstate
     - [38:37]
     - 2
     - lhn_fstate_e
   * - owner
     - [36:32]
     - 5
     - Owner in Unique and Owned.
   * - presence
     - [31:0]
     - 32
     - One bit per agent.

The states are:

* Invalid: no entry for the line, or a free way.
* Shared (P): every agent in P holds S and memory is current.
* Unique (X): only X holds the line, in E or M (E may have become M silently). P = {X}.
* Owned (X, P): X holds O (dirty) and the others in P hold S. X is in P.
* Tombstone: evicting with fstate Invalid. The victim line has no holders left and its way waits for the hand-over.

Decision table
==============

The tables give the outcome of each request against the filter entry that it finds when it becomes the active transaction on its line. Q is the requester, P the presence vector, X the owner, and "others" is P without Q. MOESI and DCT (direct transfer) are the two mode bits. A mode change applies to transactions whose decision comes after the register write. Owned entries left from MOESI mode stay valid in MESI mode and follow the same rows.

Every entry that is written keeps its evicting flag. An entry that ends with no holders while evicting becomes a tombstone (see `Same filter set`_). An entry that ends with no holders otherwise frees its way.

ReadShared
----------

The grant is S whenever the entry showed a holder other than Q, and E on a miss. The line is released after CompAck, all snoop answers, and the B response of any memory write.

.. list-table::
   :header-rows: 1
   :widths: 16 12 18 24 14 16

   * - Entry
     - Mode
     - Snoops
     - Data to Q
     - Memory write
     - Expected entry
   * - miss
     - any
     - none
     - memory, CompData(E)
     - no
     - Unique(Q), allocated
   * - Shared(P)
     - any
     - none
     - memory, CompData(S)
     - no
     - Shared(P+Q)
   * - Unique(X) or Owned(X, P)
     - DCT off, MOESI
     - SnpShared to X, KD=1
     - CompData(S) from X's data, or from memory when X answered without data
     - when X handed dirty data
     - Owned(X, P+Q)
   * - Unique(X) or Owned(X, P)
     - DCT off, MESI
     - SnpShared to X, KD=0
     - as above
     - when X handed dirty data
     - Shared(P+Q)
   * - Unique(X) or Owned(X, P)
     - DCT on, MOESI
     - SnpSharedFwd to X, KD=1
     - X forwards CompData(S). If X did not forward, CompData(S) from X's data or from memory.
     - when X handed dirty data
     - Owned(X, P+Q)
   * - Unique(X) or Owned(X, P)
     - DCT on, MESI
     - SnpSharedFwd to X, KD=0
     - as above
     - when X handed dirty data (SnpRespData dirty, fwded)
     - Shared(P+Q)

X hands dirty data (dirty = 1) when it held M or O in MESI mode, and in either mode when it answered from a pending WriteBack (state I). The memory read that follows an answer without data is issued after that answer.

ReadUnique
----------

The grant is M when dirty data reached Q (forwarded with fwd_dirty, or through the home), and E otherwise. No memory write takes place, because Q takes the dirty ownership. The line is released after CompAck and all snoop answers.

.. list-table::
   :header-rows: 1
   :widths: 22 10 18 36 14

   * - Entry
     - Mode
     - Snoops
     - Data to Q
     - Final entry
   * - miss
     - any
     - none
     - memory, CompData(E)
     - Unique(Q), allocated
   * - Shared(P)
     - any
     - SnpUnique to P
     - memory read issued with the snoops, CompData(E) after the last answer
     - Unique(Q)
   * - Unique(X), or Owned(X, {X})
     - DCT on
     - SnpUniqueFwd to X
     - X forwards CompData (M or E). If X did not forward, CompData from X's data (M if dirty), or from memory (E).
     - Unique(Q)
   * - Unique(X), or Owned(X, {X})
     - DCT off
     - SnpUnique to X
     - CompData from X's data (M if dirty, E if clean), or from memory (E) when X answered without data
     - Unique(Q)
   * - Owned(X, P) with P larger than {X}
     - any
     - SnpUnique to P
     - after the last answer: CompData(M) from the dirty data, or memory (E) when no data came
     - Unique(Q)

SnpUniqueFwd is used only when the owner is the only other holder. With other sharers, a forwarded M copy would let Q write while a sharer still reads the old value, which breaks store atomicity (Parallel Computer Organization and Design, section 7.3.3). In every row, Q receives E or M only after every invalidation it needs has been answered, or from the only other holder.

Upgrade
-------

.. list-table::
   :header-rows: 1
   :widths: 26 20 30 24

   * - Entry
     - Snoops
     - Response
     - Final entry
   * - Q in P, Shared(P) or Owned(X, P)
     - SnpInvalidate to others (none if there are none)
     - Comp(M) after the last answer
     - Unique(Q)
   * - Unique(Q)
     - none
     - Comp(M)
     - Unique(Q)
   * - Q not in P, or miss
     - as ReadUnique
     - CompData(E or M) as ReadUnique
     - Unique(Q)

When Q is a sharer under an owner X in Owned, X's dirty copy equals Q's copy, so X is only invalidated and Q takes the dirty ownership with M. The line is released after CompAck and all snoop answers.

WriteBack and Evict
-------------------

Neither sends a snoop. A WriteBack that gets GoWrite releases its line after the B response of its memory write, or when its WriteData arrives with cancel = 1 (no memory write). The others release after their Comp is sent.

.. list-table::
   :header-rows: 1
   :widths: 14 26 26 34

   * - Request
     - Entry
     - Response
     - Final entry
   * - WriteBack
     - Unique(Q)
     - GoWrite, WriteData, memory write
     - Invalid
   * - WriteBack
     - Owned(Q, P)
     - GoWrite, WriteData, memory write
     - Shared(P-Q), Invalid if empty
   * - WriteBack
     - Q in P, not the owner
     - Comp(I), stale
     - Q removed from P, Invalid if empty
   * - WriteBack
     - Q not in P, or miss
     - Comp(I), stale
     - unchanged
   * - Evict
     - Shared(P), Q in P
     - Comp(I)
     - Shared(P-Q), Invalid if empty
   * - Evict
     - Unique(Q)
     - Comp(I)
     - Invalid
   * - Evict
     - Owned(X, P), X not Q, Q in P
     - Comp(I)
     - Owned(X, P-Q)
   * - Evict
     - Owned(Q, P)
     - Comp(I)
     - Shared(P-Q), Invalid if empty
   * - Evict
     - Q not in P, or miss
     - Comp(I), stale
     - unchanged

Atomic
------

An Atomic first takes exclusive ownership at the home. When the entry has holders, SnpUnique goes to every holder, the requester included. The line data is the snooped data when any came, and otherwise a memory read issued after the last answer. On a miss the slice reads memory. Once the line is in the data buffer, the slice sends GoWrite, receives the operand flit, computes, returns the old value in one CompData flit (state I), and writes the whole line to memory, with its poison bits. The slice reserves room for the operand before it sends GoWrite, and it reserves room for at most 13 Atomics whose operand it has not started to compute. While their old values wait for DAT-out link credits, the GoWrite of a further Atomic therefore waits as well. No other message waits for it, and DAT in is never held for an operand. The entry is cleared (Invalid, or a tombstone when evicting) and no entry is allocated on a miss. The line is released after the B response of that write, and the CompData of the old value can leave later, for example while DAT-out link credits are withheld, so a later request on the line can become active before it. A misaligned or unsupported Atomic gets CompErr when it becomes active, sends nothing else and changes nothing.

DMA requests
------------

DMA requests come from the I/O-coherent port and never allocate a filter entry.

.. list-table::
   :header-rows: 1
   :widths: 14 20 20 24 22

   * - Request
     - Entry
     - Snoops
     - Data and memory
     - Final entry
   * - DMA read
     - miss or Shared(P)
     - none
     - memory read
     - unchanged
   * - DMA read
     - Unique(X) or Owned(X, P)
     - SnpData to X
     - X's data, or memory after the answer when X answered without data. Memory write when X handed dirty data.
     - unchanged, corrected from X's answer
   * - DMA full-line write
     - any
     - SnpInvalidate to every holder
     - memory write of the DMA data (full line) after the last answer
     - Invalid, or tombstone
   * - DMA partial write
     - any
     - SnpUnique to every holder
     - DMA bytes merged over the dirty data when some came, then a full-line memory write. Without dirty data, a memory write with the DMA's own strobes.
     - Invalid, or tombstone

A DMA read releases its line once its data is in the buffer, all snoop answers are in, and any memory write has its B response. A DMA write releases its line after the B response of its memory write and after its same-ID predecessor released (see `Same AXI ID`_).

Unknown presence
----------------

An entry whose state word is uncorrectable, and a lookup that misses the good ways of a set that has a quarantined way, give unknown presence. The line is then treated as held by U, the set of every agent that is enabled or still being removed, the requester included. Every request type then follows one rule: snoop U, collect any dirty data, and finish as below. The memory read, where needed, is issued after the last answer and only when no data came.

U is taken when the transaction is decided at P5. An agent in removal leaves U once its walk has ended (and, with a quarantined way, its AGENT_FLUSH_DONE write has been taken), although AGENT_REMOVING shows it until it is out, because it holds no line from then on. An agent whose AGENT_EN bit is set again while such a transaction is in flight also holds no line at that time, so whether it is in that transaction's U is free.

.. list-table::
   :header-rows: 1
   :widths: 16 20 34 30

   * - Request
     - Snoops
     - Outcome
     - Final entry
   * - ReadShared
     - SnpUnique to U
     - CompData(E) from the snooped data or memory. Memory write when dirty data came.
     - Unique(Q)
   * - ReadUnique, Upgrade
     - SnpUnique to U
     - CompData(M) from dirty data, else CompData(E) from the data or memory.
     - Unique(Q)
   * - WriteBack, Evict
     - SnpUnique to U
     - Comp(I), no GoWrite. Memory write when dirty data came (a WriteBack's own data arrives this way).
     - Invalid
   * - Atomic
     - SnpUnique to U
     - as `Atomic`_
     - Invalid
   * - DMA read
     - SnpUnique to U
     - data from the snoop or memory. Memory write when dirty data came.
     - Invalid
   * - DMA full-line write
     - SnpInvalidate to U
     - as `DMA requests`_
     - Invalid
   * - DMA partial write
     - SnpUnique to U
     - as `DMA requests`_
     - Invalid

For an uncorrectable state word, the final entry is written into the same way, which repairs it. Its evicting flag is rebuilt from the back-invalidation trackers, so a way that has a back-invalidation pending stays evicting. For a quarantined set, a final Invalid entry means that nothing is written, and Unique(Q) is written into a free way if there is one. Otherwise no entry is written, and no victim is taken, because later lookups of the line that miss will again treat it as held by U. The ReadShared grant is E, and not S, because every other copy has been invalidated.

Corrective passes
-----------------

Every row gives the expected entry, written at the first pass. When the snoop answers differ from what was expected, the tracker makes one more pass after the last answer and rewrites the entry from the answers before it releases the line. A snooped agent that answered I loses its bit. An agent that answered O is the owner of an Owned entry. When nobody answered O and the requester did not take E or M, the entry is Shared. Agents that were not snooped keep their bits, and the requester's bit follows the table. Two cases are common: the owner had evicted (its WriteBack or Evict waits behind this transaction), and a Unique owner was clean E and answered S to a KeepDirty SnpShared.

Dirty data that reaches the home while no agent keeps or takes dirty ownership is written to memory by the transaction that received it, whatever the request type.

Where requests meet
===================

This section gives the outcome, or says that the order is free, for every place where two requests can meet.

Same line
---------

* The slice has at most one active transaction per line. Later requests on the line wait in the order in which they entered the coherence pipeline. The order in which requests of different agents enter the pipeline is free.
* A back-invalidation of the line is placed right behind the active transaction, ahead of the waiting requests.
* A line stays active until CompAck, so no snoop for the line reaches an agent while its CompData or Upgrade Comp for that line is in flight.
* Writeback crossing: when a transaction snoops an agent whose WriteBack of the line waits behind it, the agent answers from its writeback buffer (SnpRespData, I, dirty) and cancels the WriteBack. The data goes to the requester (M) or to memory. When the WriteBack becomes active, the agent is no longer in the entry and the WriteBack gets Comp.
* A GoWrite that reaches an agent whose WriteBack was cancelled is answered with WriteData cancel = 1. The slice writes no memory and releases the line.
* Upgrade after invalidation: an Upgrade whose requester lost its copy to an earlier transaction is served as ReadUnique and completes with CompData.
* Stale WriteBack and Evict: a WriteBack or Evict from an agent that is no longer in the entry gets Comp(I) and changes nothing.
* A memory write holds its line until its B response, so a later read of the line sees the write.
* Requests on different lines are not ordered, except DMA writes with one AXI ID.

Same filter set
---------------

* Passes on one set are serialized in the pipeline and see each other's writes. This costs latency and has no other visible effect.
* A read that allocates in a set with no free way takes a victim way when a back-invalidation tracker is free. The victim is never an evicting, tombstone or quarantined way. The victim entry is marked evicting, and it stays the victim line's entry until the way is handed over. The read starts its memory read at once, but it sends CompData only after its own entry is in the filter.
* The victim is chosen at P4 by MODE.victim_policy among the ways that may be taken. Policy 0 takes a single sharer when one of those ways holds one, and which single sharer it takes is free. When none does, any of them can be the victim. A single sharer is an entry with exactly one presence bit set, whatever its state. Shared by one agent, Unique, and Owned with no other sharer all count, and Owned with any sharer does not. Policy 1 takes a pseudo-random way, and any way that may be taken can be the victim.
* A read that finds no victim (no back-invalidation tracker free, or no way that may be taken) makes another pass later. It is not retried. At most four back-invalidations are in progress.
* A free way is Invalid, not evicting and not quarantined. A tombstone is neither free nor a victim.
* Transactions on the victim line that are already active, or wait ahead of the back-invalidation, proceed normally and keep the evicting flag.
* When a pass leaves a tombstone, whether the back-invalidation hands the way over before the next request on the victim line becomes active is not visible at the ports and is free. That request then either finds the tombstone and writes its entry with the evicting flag kept, or misses and allocates a fresh entry.
* Hand-over: any pass that leaves an evicting entry without holders writes a tombstone and wakes the back-invalidation of that line. In every one of its passes, the back-invalidation checks its way. When the way no longer holds the victim line, or holds a tombstone, it writes the reading transaction's entry into the way, tells the read, and frees its tracker at once. When it is the active transaction and the victim still has holders, it sends SnpUnique to every holder and writes the new entry in the same pass. It then keeps the victim line locked until the answers are in and any dirty data has been written to memory.
* Until the back-invalidation's snoops are answered, the victim line may have no entry. Inclusion then holds in the form given in `Targets and invariants`_.
* When the victim way turns out to be quarantined, the back-invalidation ends without snoops and the read picks a way again in a new pass.

Same tracker pool
-----------------

* Trackers 0 to 123 serve agent requests and DMA requests. Trackers 124 to 127 serve only back-invalidations, the walker's included. htrk values are opaque to agents.
* The I/O port holds at most 32 bursts from their address handshake to their B handshake or last R beat, and holds its address channels not ready while it holds 32. A burst waits for a general tracker while none is free.
* A request without a grant is admitted under the rules of `Retry and fairness`_. A resend always allocates its promised tracker.
* When a general tracker frees while both DMA requests and the retry queue wait, they take free trackers in turn.
* A request holds its tracker from the cycle in which the coherence pipeline takes it until its transaction ends. A read answered with CompData ends with its CompAck, and an Evict ends with its Comp. A request that waits behind an earlier transaction on its line holds its tracker while it waits.
* The coherence pipeline takes one pass a cycle, so at most one tracker is allocated a cycle. A request takes one pass when it is taken, and a request that waits behind an earlier transaction on its line takes a second pass when that transaction releases the line.
* On an idle slice the coherence pipeline takes a request in the second cycle after its REQ flit, and the first snoop flit of its transaction leaves on SNP out in the eighth.
* A tracker whose transaction ends with a CompAck on RSP in in cycle *a* can be allocated to a waiting request from cycle *a* + 4. One whose transaction ends with a Comp on RSP out in cycle *c* can be allocated from cycle *c* + 3. Trackers that hold a line are freed one a cycle, so when two become free for reuse in the same cycle, the second is free a cycle later. The waiting request still needs its turn in the pipeline (see the head timer below).

Retry and fairness
------------------

This is the specification of the retry feature. A fresh request is one sent with a request credit, and it waits in the slice from its acceptance (the REQ flit with a credit) until it allocates a tracker or gets Retry. Its set is the filter set of its line (see `Set index`_).

* A fresh request is admitted when four conditions hold: a general tracker is free and not promised to a grant, the retry queue is empty and no grant awaits its resend, either the request is high class or at least 8 general trackers are free and not promised, and no fresh request on the same set that was accepted earlier still waits in the slice. The last condition holds whatever the classes, and it counts requests behind another request of their own agent too.
* A request that cannot be admitted waits at the head of its agent's ingress buffer. When it has counted 64 cycles at the head, it gets Retry (its txn, its class in prio) and leaves the buffer, and its request credit returns. Short shortages therefore do not send every request through the retry path.
* A head is retried only when no fresh request on its set that was accepted earlier still waits, and only while its own (agent, class) pair is not in the retry queue.
* Retry records form one queue of (agent, class) pairs in retry order. A pair is in the queue at most once, with one retry.
* When a general tracker is free and not promised and the retry queue is not empty, the tracker is promised to the head pair and the agent gets CreditGrant with that class, unless an earlier grant for a request on the same set still awaits the allocation of its resend. The head pair then waits.
* The agent uses a grant for its oldest retried request of that class and sends it with resend = 1 and the same class. A resend needs no request credit (the grant is its credit). It goes into an ingress slot of its own, is never retried, and always allocates the promised tracker. Resends on one set allocate in grant order.
* The class sets admission only. Grants follow the queue order whatever the class.

On a contested line these rules give every request at most 31 ownership transfers of the line from its first acceptance to its own, for both classes. Take request X of agent A on line L. Every request that gets L before X is either in the slice when X is accepted or sent later. One that is sent later was accepted after X. While X waits fresh, a later request on X's set is neither admitted nor retried ahead of it. If X is retried, the later one is held by the queue and the grant until X's resend allocates, or is retried after X, so it is granted after X and its resend allocates after X's. A later request on L therefore links behind X on the line. The requests in the slice when X is accepted belong to other agents, at most one per agent on L, and an agent whose request completes asks again only with a later request. So at most one request from each of the 31 other agents takes L before X. A low-class X held by the headroom holds back the later requests on its set, high class included, so the bound does not depend on the class.

No head waits without bound. The rules above leave some cases open, and the slice settles them as follows:

* The head timer counts the cycles in which the general trackers that are not allocated (free ones, whether promised or not) are fewer than the head's class needs: one for the high class, eight for the low class. A head held back only by an earlier request on its set counts while fewer than eight are not allocated. A head refused only because the queue or a grant goes first counts in its turn: in each cycle one such head counts, round-robin over the agents. A cycle in which the head waits for its turn in the pipeline (another agent, a re-pass, or a pass on its set or bank) does not count. A tracker counts as not allocated from the cycle before the one in which it can be allocated again (cycle *a* + 3 or *c* + 2, as given under `Same tracker pool`_). The count restarts for every new head. A head that has counted 64 cycles is no longer admitted, and it gets Retry as soon as the conditions above allow.
* At most one Retry and one CreditGrant are decided in a cycle. Heads that may be retried together get Retry one a cycle, in round-robin order over the agents.
* When a Retry and a grant are decided in the same cycle, the Retry acts first, and it leaves on RSP out ahead of the CreditGrant.
* A resend that holds a grant of its class but has a malformed opcode uses the grant, returns the promised tracker to the pool and is logged as ERR_BAD_OPCODE. It returns no request credit, because it used none.
* A grant awaits its resend, and holds fresh requests back, until the resend has allocated its promised tracker. A resend that waits in the slice for its turn in the pipeline therefore still holds them back.
* A fresh request from an agent that holds a grant is treated like any other fresh request. It needs a request credit and is subject to the admission rule.

Same AXI ID
-----------

* Writes with one ID run their snoops in parallel, but each releases its line (the point at which any reader sees it) only after its predecessor with that ID released. B responses of one ID leave in issue order.
* Reads with one ID return their R data in issue order. The slice sends all beats of a burst before the first beat of the next, so beats of different bursts are never interleaved, whatever their IDs.
* Reads and writes are not ordered with each other, and different IDs are not ordered.

Data buffer banks and channels
------------------------------

Data buffer bank conflicts change timing only. The two flits of a message keep their order, and flits of different messages may interleave. RSP out, DAT out and SNP out are not ordered with one another. The order of home messages to one agent for different lines is free.

Memory port
===========

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Signal
     - Value
   * - ``awid``, ``arid``
     - Tracker number. Each ID has at most one read and one write outstanding.
   * - ``awaddr``, ``araddr``
     - {line, 6'b0}
   * - ``awlen``, ``arlen``
     - 1 (two beats, the first with bytes 0 to 31)
   * - ``awsize``, ``arsize``
     - 5 (32 bytes)
   * - ``awburst``, ``arburst``
     - 2'b01 (INCR)
   * - ``awcache``, ``arcache``
     - 4'b0011 (normal, non-cacheable, bufferable)
   * - ``awprot``, ``arprot``
     - 3'b000
   * - ``wstrb``
     - All ones, except a DMA partial write without dirty data, which carries the DMA's strobes (a beat may have none).
   * - ``wuser``, ``ruser``
     - Poison, one bit per 64-bit word of the beat. Memory takes a word's poison from WUSER only when all eight bytes of the word are strobed, so WUSER of a partly strobed word is free.
   * - ``wlast``
     - On the second beat.
   * - ``bready``, ``rready``
     - May be low at times. The memory must follow the AXI handshake.

At most 64 reads and 32 writes are outstanding. W beats follow the order of their AW. R beats of different IDs may interleave, and the two beats of one read arrive in order. B responses may come in any order. RRESP SLVERR or DECERR poisons every word of the beat and is logged. BRESP SLVERR or DECERR is logged and the transaction completes normally (a DMA write then gets SLVERR on its B).

Reads and writes go to memory independently. A read held by AR not ready never holds up a write, and a write held by AW or W not ready, or by the limit of 32 outstanding writes, never holds up a read. The order of a read and a write is therefore free. A read of a line whose memory write is in progress waits for that write's B response (see `Same line`_), so it still sees the write.

I/O-coherent port
=================

The port accepts bursts that stay within one 64-byte line, of any size up to 32 bytes a beat, INCR or WRAP, with data on the byte lanes that AXI4 gives for the address. Each accepted burst takes one tracker and follows `DMA requests`_. A write whose strobes cover all 64 bytes of the line is a full-line write, and any other write is partial.

* A burst that crosses a line, is FIXED or of the reserved burst type, has a size above 32 bytes, or is an illegal WRAP gets SLVERR and does nothing. A read returns arlen+1 beats of SLVERR, and a write takes all its beats before B SLVERR. These responses keep the issue order of their ID and are not logged.
* Exclusive accesses (``awlock``, ``arlock``) are served as normal accesses with OKAY, which tells the master that exclusives are not supported. AxCACHE and AxPROT are ignored.
* W beats are taken only after their AW has been accepted.
* An R beat gets SLVERR when one of its active byte lanes lies in a poisoned word (the data is still returned). A write whose memory write got an error response gets B SLVERR. Bytes written by the DMA clear the poison of a 64-bit word only when all eight bytes of the word are written.
* A read returns the line as it is when the read's turn comes on the line. B is sent after the write is visible, that is, after its memory B response and its same-ID predecessor.

Mode changes
============

Each pass reads MODE at the stage that uses it: moesi and direct_transfer at P5, victim_policy at P4. A write to MODE applies to every pass that reaches that stage in the cycle after the access cycle of the write or later, and the slice need not be idle.

A transaction decided before the write completes under the modes of its decision. Its snoops keep their opcode and KeepDirty, a forwarded CompData stays forwarded, and its corrective pass rewrites the entry from the answers as in `Corrective passes`_, whatever the mode is then. Entries keep the state they were written with. After a change to MESI, an Owned entry is served by the Owned rows of the tables until a transaction on the line replaces it, and dirty data that no agent keeps or takes goes to memory. The invariants of `Targets and invariants`_ hold across a mode change.

Agent removal and maintenance
=============================

These rules specify the removal feature. Its registers are AGENT_EN, AGENT_REMOVING, AGENT_FLUSH_WAIT, AGENT_FLUSH_DONE and AGENT_OUT (see `Register map`_).

#. Software stops the agent's new ReadShared, ReadUnique, Upgrade and Atomic requests, and then clears the agent's bit in AGENT_EN. The agent may go on writing back and evicting lines. From then on, new ReadShared, ReadUnique, Upgrade and Atomic requests from the agent, resends included, get CompErr without allocating. A resend's promised tracker goes back to the pool. WriteBack and Evict are still served, request credits are still returned, and the agent is still snooped.
#. The agent is drained when its ingress buffer is empty and it has no tracker, no queued retry and no grant awaiting a resend. The agent's queued retries still get their grants.
#. The walker then back-invalidates every entry with the agent's bit, sending SnpUnique to that agent only. Dirty data is written to memory.
#. When no way of the filter is quarantined, the agent is out. Otherwise a quarantined way may hold one of its lines, and the walker cannot find such a line. The agent then stays in removal (AGENT_FLUSH_WAIT bit set). It is still snooped under unknown presence, and its WriteBack and Evict are still served. Software makes the agent write back its whole cache (each line by WriteBack or Evict at its home) and then writes 1 to the agent's bit in AGENT_FLUSH_DONE. Only then is the agent out.
#. The agent goes out only when no message is left between it and the slice: every request of it that reached the slice, a retried one included, has had its last response, no snoop flit is owed to it, and every snoop sent to it has been answered. A WriteBack or Evict that a tracker still serves therefore keeps the agent in removal. When the agent is out, AGENT_OUT shows it. It is never snooped, its REQ flits are dropped and logged (ERR_AGENT_OFF), and it holds no request credits. Setting the AGENT_EN bit again returns two credits. A bit set again before the agent is out takes effect when it is out.

The slice cannot tell when an agent has stopped sending. A request sent after the bit is cleared gets CompErr while the agent is in removal, but the agent can look drained between two such requests and go out, and a later flit is then dropped without a response. A WriteBack or Evict still in the mesh when the agent goes out is dropped the same way. Software therefore resets the agent's request state before it sets the AGENT_EN bit again.

A removal back-invalidation clears the bits of the agents it snoops and leaves the other holders in the entry. Unique of a removed agent becomes Invalid, and Owned by a removed agent becomes Shared by the remaining sharers once its dirty data is in memory. When several agents are in removal, one back-invalidation may snoop every one of them that the entry holds.

The walker visits one set a pass and has at least one pass in sixteen while it has work. The order in which it visits the sets is free. A filter flush back-invalidates every valid entry, and lines allocated behind the walker stay. A scrub reads each set at a programmed interval, writes back corrected rows, and handles uncorrectable words as in `Errors`_. Scrub and a removal or flush walk take turns, so at most one scrub pass goes between two passes of the walk at any SCRUB_INTERVAL. Once the walk has visited its last set it makes no more passes, and while its round waits for back-invalidation answers scrub runs at its own interval. Read-window passes go ahead of both.

A walk round for removal starts when the walker has no round under way and some agent in removal has drained, and it walks the agents drained by then. An agent that drains while a round runs, a flush round included, waits for the next round. A flush round that starts when an agent has drained also serves as that agent's walk. A flush while agents wait in AGENT_FLUSH_WAIT visits every set as any flush does, but it is not their walk. They stay in AGENT_FLUSH_WAIT until AGENT_FLUSH_DONE, and MAINT_STATUS.removal_busy stays clear (see `Register map`_).

Scrub passes are requested by a count of clock cycles. With A the access cycle of the write that sets SCRUB_CTRL.enable and N the value of SCRUB_INTERVAL (zero acts as one), the count starts in cycle A+1 and the first pass is requested in cycle A+N+1. The first pass therefore comes one whole interval after the write, not at the write. The count stops while a request waits and starts again in the cycle after the coherence pipeline accepts the pass, so each later request comes N cycles after that. On an idle slice the pipeline accepts a pass in the cycle before it enters P1. Scrub thus never runs faster than one pass per interval, also when software switches it off and on again. Clearing the enable stops the count and drops a request that is still waiting, so no scrub pass is accepted after the access cycle of the clearing write. A pass accepted in that cycle or before still enters P1. Setting the enable again starts a new count from zero.

A pass enters P1 no earlier than the cycle of its request. When the walker has no other work and the slice is idle, it enters P1 at most 16 cycles after the request. An error that a pass finds is counted in ERR_COUNT and in the ERR_CNT register of its code by the sixth cycle after the cycle in which the pass entered P1, so a read whose setup cycle is that cycle or later shows it.

Reset
=====

Reset is synchronous and active low. It is the reset of the slice's one clock domain, and it forgets every filter entry and every transaction in flight. It is therefore correct only together with a reset of the agents' caches, the mesh and the memory behind the master port, or when they hold no line or transaction of this slice.

Reset clears every control state: trackers, hazard lists, ingress buffers and request-credit counts, the retry queue and grants, link-credit counters (to zero), snoop counters, data-buffer line states, outstanding AXI counts, quarantine marks (the sweep rewrites them), the error log, and the registers (modes to their reset values). Data-buffer contents are not cleared, because every line is written before it is read. From the first clock edge with ``rst_n`` low, every valid and ready output is low, ``irq`` is low, and ``pready`` is low. Inputs are ignored while ``rst_n`` is low, link-credit pulses included.

Cycle 0 is the first cycle with ``rst_n`` high. The filter sweep writes zero (the code word of an Invalid entry) to one row of every bank a cycle, in cycles 0 to S-1 with S = FILTER_SETS/4 (1,024 at full size, 64 for layout). During the sweep:

* No request credit is returned, and any REQ flit is an error (no credit).
* The AXI slave holds ``awready``, ``wready`` and ``arready`` low.
* APB answers with zero wait states, and STATUS.init_done reads 0.
* Link-credit pulses are counted.
* RSP in and DAT in flits are unexpected and logged.

STATUS.init_done reads 1 from cycle S. In cycles S+2 to S+2N+1 (N agents that are not out) the slice returns one request credit a cycle: first one to each such agent in increasing order, then a second one in the same order. An agent whose AGENT_EN bit is cleared during the sweep is in removal, not out, so it gets its two credits like any agent in removal, and it holds none once it is out. An agent may use a credit from the cycle in which its pulse is seen. The AXI slave may accept transfers from cycle S.

Errors
======

Every error event is counted, and the first one since ERR_STATUS was cleared is captured with its code, agent, tracker and line (the register map gives the log). Correctable errors are logged like the others. A filter error is reported by every pass that reads the word, so a quarantined way or an unrepaired state word is logged again at each lookup of its set. A pass reports one filter event: an uncorrectable tag word first, then an uncorrectable state word, then a correction. The event names the requester and the tracker of the pass (agent 0 for a back-invalidation, agent and tracker 0 for a walker pass). Its line is the line looked up for an uncorrectable tag word, and otherwise the line that the lowest way with that error holds. A walker pass looks up the line with tag zero in its set, so a logged line always gives the set.

A REQ flit from an agent that is out is ERR_AGENT_OFF whatever its opcode. Otherwise a flit without a credit or a grant of its class is ERR_NO_CREDIT whatever its opcode.

.. list-table::
   :header-rows: 1
   :widths: 30 18 52

   * - Case
     - Code
     - Effect
   * - REQ flit without a credit (agents from NUM_AGENTS up never hold one), or a resend without a grant of its class
     - ERR_NO_CREDIT
     - Dropped. No response.
   * - REQ flit from an agent that is out
     - ERR_AGENT_OFF
     - Dropped. No response.
   * - REQ opcode 6 or 7, RSP in opcode 3, DAT in opcode 3 or CompData
     - ERR_BAD_OPCODE
     - Dropped. A malformed request returns its credit and gets no response. Each malformed DAT-in flit is one event.
   * - Answer, CompAck or WriteData that no tracker waits for from that agent
     - ERR_UNEXPECTED
     - Ignored, data not stored. An unexpected SnpRespData or WriteData is one event, logged even when its idx 1 flit never comes. When the flits of a stray message interleave with those of another message to a tracker number with the same low log2(NUM_TRACKERS) bits, each stray message is one or two events. An Atomic's operand flit whose idx is not addr[5] is a WriteData that no tracker waits for.
   * - Filter word with a correctable error
     - ERR_FLT_CE
     - Corrected in the pass, and the row is written back.
   * - Uncorrectable tag word
     - ERR_FLT_UE_TAG
     - The way is quarantined until reset: never matched, never free, never a victim. Lookups in that set that miss the good ways get unknown presence.
   * - Uncorrectable state word
     - ERR_FLT_UE_STATE
     - A lookup of the line the way holds gets unknown presence, and the transaction rewrites the word. Other passes that see the word do not use the way.
   * - Data buffer single-bit error
     - ERR_BUF_CE
     - Corrected on read.
   * - Data buffer double-bit error
     - ERR_BUF_UE
     - The 64-bit word is poisoned.
   * - Memory RRESP SLVERR or DECERR
     - ERR_AXI_RD
     - Every word of the beat is poisoned.
   * - Memory BRESP SLVERR or DECERR
     - ERR_AXI_WR
     - Logged. The transaction completes normally.
   * - Misaligned or unsupported Atomic
     - none
     - CompErr, nothing changes.
   * - DMA burst crossing a line, FIXED, or otherwise unsupported
     - none
     - SLVERR, nothing done.
   * - APB unmapped address or write to a read-only register
     - none
     - PSLVERR, nothing changes.

Poison is carried and never logged: on DAT flits, on WUSER and RUSER, and as SLVERR on the AXI slave. A poisoned word keeps its poison through every merge that does not write all its bytes.

Set index
=========

With SET_W = log2(FILTER_SETS) and t = line[2*SET_W-1:SET_W], the set is line[SET_W-1:0] ^ t ^ (t << 1), masked to SET_W bits. The tag stored in the filter is line >> SET_W, and the line is rebuilt from tag and set by inverting the same fold. The bank is set[1:0], and the row within the bank is set >> 2.

The chip's slice hash is assumed to be: slice bit i (i = 0 to 3) is the XOR of every line bit j with j mod 4 = i. Over line bits [23:0], the 12 set bits and the 4 slice bits are linearly independent over GF(2). Take a combination that vanishes, with coefficients a_k on set bit k and b_i on slice bit i. Line bit k (k below 12) occurs only in set bit k and slice bit k mod 4, so a_k = b_(k mod 4). Line bit 12+k occurs in set bits k and k+1 and in slice bit k mod 4, so a_(k+1) = 0 for k = 0 to 10, and a_11 + b_3 = 0. Hence every coefficient is zero. A slice therefore sees all 4,096 sets equally, in any aligned region of 2^24 lines. The plain index line[11:0] ^ line[23:12] fails this test, because the XOR of set bits i, i+4 and i+8 equals slice bit i there, so one slice would use only 256 sets. The same argument holds for SET_W = 8 over line bits [15:0].

Verification view
=================

The testbench reads and writes the filter through the RAM models: ``u_filter.g_bank[b].u_ram`` under the lhn_top instance holds bank b, and its functions ``peek(row)`` and ``poke(row, value)`` access row set >> 2. A row holds the 16 ways, way w at bits [w*ENTRY_W +: ENTRY_W].

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Item
     - Full size (SET_W 12)
     - Layout (SET_W 8)
   * - TAG_W = 42 - SET_W
     - 30
     - 34
   * - Tag code word TAG_CW = {tag_chk, tag}
     - 37 (7 check bits)
     - 41 (7 check bits)
   * - State code word {state_chk, state_word}
     - 47 (7 check bits)
     - 47
   * - ENTRY_W
     - 84
     - 88
   * - Row width
     - 1,344
     - 1,408

Within an entry, bits [TAG_CW-1:0] are the tag code word (tag in the low TAG_W bits), and the bits above are the state code word (state word in its low 40 bits). The check width is that of the SECDED code of the common blocks (Hamming bits and overall parity). An all-zero code word is valid and decodes to an Invalid entry. The testbench injects errors by flipping bits of a peeked row and poking it back: one flipped bit in a word is correctable, and two in one word are uncorrectable. It needs no knowledge of the check bits for this. A pass that is between its read and its row write (P1 to P6) writes back the row it read, so a flip must be poked into a set that no pass holds, for example while the slice is idle. When a pass writes a row back, it writes every uncorrectable tag word, and every uncorrectable state word that it does not rewrite, as a fresh code word with its two lowest check bits inverted, so these words stay uncorrectable in the RAM until the reset sweep.

The data buffer is reached the same way. ``u_databuf.u_core.u_banks.g_bank[b].u_ram`` under the lhn_top instance holds bank b, and tracker t's flit idx i sits in bank 2*t[0] + i at row t >> 1. A row is 292 bits wide and holds the four 64-bit words of the flit, word w in cell [w*73 +: 73]: data in the low 64 bits, 8 check bits above them, and the poison bit on top. One flipped bit in the 72 data and check bits of a word is corrected on read (ERR_BUF_CE), and two are uncorrectable, which poisons the word (ERR_BUF_UE). A flit is written when its data arrives and read when it leaves, so a flip must be poked while the line sits in the buffer, for example while the agent holds its CompAck or a snoop answer is held back.

The memory model of the testbench and the reference model start from the same content: 64-bit word w (0 to 7) of line L is ({L, w[2:0]} zero-extended to 64 bits) times 64'h9E37_79B9_7F4A_7C15, modulo 2^64.

Targets and invariants
======================

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Target
     - Requirement
     - Measured by
   * - Read bandwidth
     - 32 agents streaming ReadShared misses to distinct lines, memory latency 120 cycles: read data fills at least 90% of the memory R channel, 0.45 lines a cycle.
     - make test (dr8_bandwidth)
   * - Snoop latency
     - Idle slice, a request that hits a line held modified elsewhere: its snoop flit leaves within 8 cycles of the REQ flit.
     - make test (dr10_snoop_latency)
   * - Fairness
     - 32 agents requesting ownership of one line: no request completes later than 31 other ownership transfers after it was first accepted, counting retries.
     - make test (dr7_fairness_classes)
   * - Clock
     - 333 MHz at the ASAP7 slow corner.
     - make synth, make pnr

No result is recorded in this document. The README gives the measured figures with the make target that produced each.

The testbench checks three invariants:

* Single writer or multiple readers per line at every instant.
* Inclusion: every line an agent holds has a filter entry with that agent's bit set, or the active transaction on that line has an invalidating snoop outstanding to that agent. A line in a set with a quarantined way that misses the good ways counts as held by every agent.
* Every tracker, buffer line and credit is eventually returned.

Every read is checked against the reference model's global store order per address.

Registers
=========

.. include:: registers.rst
