==========================
Tile TCM (``jv_tcm``)
==========================

1 Design
========

The TCM holds 64 KiB in eight banks. Each bank is one 256 x 256-bit single-port
macro behind ``jv_sram_sp``. Bank ``addr[7:5]`` and row ``addr[15:8]`` select a
32-byte row, so consecutive rows fall in consecutive banks. Two requester
ports share the banks: the scalar port (64-bit data, from the core) and the
vector port (256-bit data, from the VLSU). Both use ``jv_tcm_if``.

Every request is answered exactly two cycles after the cycle in which it is
accepted, so responses leave each port in request order, one per cycle at
most. Responses are always accepted. ``rsp_rdata`` is undefined for writes.

The macro output passes one bank-select multiplexer into a row register.
The response, the merge of a partial write and the atomic operation are
formed from that register in the following cycle.

2 Requests
==========

The requests each port accepts are listed below.

.. list-table:: Requests
   :header-rows: 1
   :widths: 14 22 64

   * - Port
     - ``req_op``
     - Behaviour
   * - Scalar
     - ``TOP_READ``
     - Reads 1 to 8 bytes. ``rsp_rdata`` is the aligned doubleword holding
       the address (byte i is ``(addr & ~7) + i``)
   * - Scalar
     - ``TOP_WRITE``
     - Writes the bytes of ``req_wmask`` in the aligned doubleword, with
       ``req_wdata`` in the same lanes
   * - Scalar
     - ``TOP_AMO*``
     - ``req_size`` ``SZ_4`` or ``SZ_8``, naturally aligned. The operand is
       in its natural lanes of ``req_wdata``. ``rsp_rdata`` is the aligned
       doubleword before the operation, so the old value sits in its lanes
   * - Vector
     - ``TOP_READ``
     - Reads the 32-byte row at ``req_addr`` (32-byte aligned)
   * - Vector
     - ``TOP_WRITE``
     - Writes the bytes of ``req_wmask`` in the row, byte i at ``addr + i``

The macros have no write mask. A vector write with all 32 mask bits set is
written in the accepting cycle. Every other write and every atomic operation
is a read-modify-write. Its row is read in the accepting cycle and written
back two cycles later, and its bank accepts no other request in the two
cycles after acceptance.

3 Arbitration and order
=======================

``req_ready`` of the scalar port comes from a flip-flop and does not depend
on the request. It is set for the next cycle when no bank will be held by a
read-modify-write in that cycle and no vector request waits after losing its
bank to the scalar port. A scalar request is accepted whenever ``req_ready``
is high, and it wins its bank over the vector port. Every read-modify-write,
of either port, therefore keeps the scalar port waiting for the two cycles
after its acceptance, whichever bank the next scalar request addresses.

``req_ready`` of the vector port is high when its bank is not held and a ready
scalar request does not address the same bank. A partial vector write is also
refused while a scalar request waits for the held banks to clear. The vector
``req_ready`` depends on the port's own operation and mask but not on its
``req_valid``. The two ports are accepted in the same cycle when they address
different banks.

After the scalar port takes a bank from a vector request, the scalar
``req_ready`` stays low until that vector request is accepted or withdrawn.
A waiting request is therefore accepted within six cycles.

Requests to one bank are performed in the order they are accepted, whichever
port they come from. A read accepted after a write to the same address
returns the written data.

4 Reset
=======

``req_ready`` and ``rsp_valid`` are low while ``rst_ni`` is low. A request
that has not been answered when reset is asserted gets no response. A full-row
vector write is performed in the cycle it is accepted. Every other write or
atomic operation that has not been answered is not performed. RAM contents are
kept through reset. Every bank is free in the first cycle after reset.

5 Verification
==============

The unit testbench in ``dv/tcm`` has its own reference model written from
sections 2 to 4. It drives both ports at random and checks every read and
atomic result, the acceptance of requests in the first cycle after reset and
a bound of eight cycles on any wait. The bound checker ``jv_tcm_chk`` asserts
the fixed response latency, that each accepted write reaches its bank and row
with its enabled bytes, and that no ready is high in reset.

.. list-table:: Tests
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Content
   * - ``tcm_random``
     - Random mixed traffic of both ports over the whole TCM, with withdrawn
       scalar requests
   * - ``tcm_amo``
     - Every atomic operation in both sizes and both word halves against edge
       operands, then atomic-heavy traffic with vector reads and partial writes
   * - ``tcm_conflict``
     - Directed read-after-write sequences across the ports on one row, then
       both ports at full rate on two banks
   * - ``tcm_reset``
     - Sixty resets in mid-traffic, each followed by requests in the first
       cycle after reset
