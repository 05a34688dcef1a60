Registers
=========

The register block is an APB4 slave on ``clk`` with 32-bit registers and a 12-bit address.
Every transfer takes the setup cycle and one access cycle. PREADY is low while reset is asserted and high from the second cycle after reset on.
We sample the read data and the error response in the setup cycle and hold them through the access cycle.
A write takes effect at the end of its access cycle, so a read that follows it back to back returns the new value.

PSLVERR is asserted in the access cycle of a transfer to an unmapped address (any address not in the table below, including one that is not a multiple of four) and of a write to a read-only register.
Such a write changes nothing, and an erroring read returns zero.
Writes use byte lane 0 only, so a write with PSTRB[0] low changes nothing.
PPROT is ignored.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 14 48

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ID
     - RO
     - 0x4C48_4E01
     - Block identifier
   * - 0x004
     - MODE
     - RW
     - 0x0000_0000
     - Protocol modes
   * - 0x008
     - AGENT_EN
     - RO
     - 0xFFFF_FFFF
     - Agent enables, all set (agent removal is not built)
   * - 0x00C
     - STATUS
     - RO
     - see fields
     - Filter initialization and tracker occupancy
   * - 0x010
     - ERR_STATUS
     - RW1C
     - 0x0000_0000
     - Error log state
   * - 0x014
     - ERR_INFO0
     - RO
     - 0x0000_0000
     - Code, agent and tracker of the logged error
   * - 0x018
     - ERR_LINE_LO
     - RO
     - 0x0000_0000
     - Line address bits 31:0 of the logged error
   * - 0x01C
     - ERR_LINE_HI
     - RO
     - 0x0000_0000
     - Line address bits 41:32 of the logged error, in bits 9:0
   * - 0x020
     - ERR_COUNT
     - RO
     - 0x0000_0000
     - Error events since reset
   * - 0x024
     - IRQ_EN
     - RW
     - 0x0000_0000
     - Interrupt enable

Bits not listed in the field tables read as zero and ignore writes.

Fields
------

.. list-table:: MODE
   :header-rows: 1
   :widths: 12 22 12 54

   * - Bits
     - Field
     - Reset
     - Meaning
   * - 0
     - moesi
     - 0
     - 1 selects MOESI (KeepDirty set on SnpShared and SnpSharedFwd), 0 selects MESI
   * - 1
     - direct_transfer
     - 0
     - 1 lets an owner forward CompData straight to the requester
   * - 3:2
     - victim_policy
     - 0
     - 0 prefers an entry with a single sharer, 1 takes a pseudo-random way. Values 2 and 3 are reserved

A mode change applies to transactions that reach P5 after the write.

.. list-table:: STATUS
   :header-rows: 1
   :widths: 12 22 66

   * - Bits
     - Field
     - Meaning
   * - 0
     - init_done
     - The filter sweep after reset has finished (0 during the sweep)
   * - 15:8
     - trk_busy
     - Trackers allocated, 0 to 128

.. list-table:: ERR_STATUS
   :header-rows: 1
   :widths: 12 22 66

   * - Bits
     - Field
     - Meaning
   * - 0
     - valid
     - An error is logged in ERR_INFO0 and ERR_LINE. Write 1 to clear
   * - 1
     - overflow
     - An error event was not logged because the log was full or another unit's event won the same cycle. Write 1 to clear

.. list-table:: ERR_INFO0
   :header-rows: 1
   :widths: 12 22 66

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - code
     - Error code, see below
   * - 8:4
     - agent
     - Agent named by the event
   * - 15:9
     - tracker
     - Tracker named by the event (0 for ingress events)

Error log
---------

Every unit reports at most one error event a cycle.
ERR_COUNT adds every event of every unit and stops at 0xFFFF.
While ERR_STATUS.valid is clear, the first event is logged into ERR_INFO0, ERR_LINE_LO and ERR_LINE_HI and valid is set.
The line fields are zero for events of units that do not keep the line address: the data buffer, the memory port, the snoop unit and the tracker's unexpected-message events. Their tracker field names the transaction, which for the memory port is the AXI ID.
The log then holds until software writes 1 to valid.

When several units report in one cycle, we log the event of the first unit in this order: ingress, filter, tracker, snoop, data buffer, memory port.
Overflow is set by any event that is not logged, which covers an event arriving while valid is set and the other events of a cycle with several.
If the write that clears valid and a new event fall in the same cycle, the new event is logged and valid stays set.
Likewise, an event that sets overflow in the cycle of a write clearing overflow leaves it set.

The ``irq`` output is ERR_STATUS.valid AND IRQ_EN bit 0, a level from flops.

.. list-table:: Error codes
   :header-rows: 1
   :widths: 10 24 66

   * - Code
     - Name
     - Event
   * - 1
     - FLT_CE
     - Filter word corrected
   * - 2
     - FLT_UE_TAG
     - Uncorrectable filter tag word
   * - 3
     - FLT_UE_STATE
     - Uncorrectable filter state word
   * - 4
     - BUF_CE
     - Data buffer word corrected
   * - 5
     - BUF_UE
     - Uncorrectable data buffer word
   * - 6
     - AXI_RD
     - Error response on a memory read
   * - 7
     - AXI_WR
     - Error response on a memory write
   * - 8
     - NO_CREDIT
     - Request flit from an agent holding no request credit, or from an agent number at or above the configured agent count
   * - 9
     - BAD_OPCODE
     - Request flit with opcode 6 or 7. The flit is dropped and its credit returned
   * - 10
     - UNEXPECTED
     - Response or data flit that no tracker waits for
   * - 11
     - AGENT_OFF
     - Request from an agent that is not enabled

The software view of these registers is the C header ``sw/lhn_regs.h``.
