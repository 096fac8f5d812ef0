==================================
Salado-HN Interface Specification
==================================

1 Block and configurations
==========================

Salado-HN is the coherent home node of the SoC. It serializes all shareable
accesses made by four caching CPU clusters (C0 to C3) and three I/O-coherent
masters (IO0 to IO2), keeps an inclusive snoop filter of the lines each
cluster may hold, and reaches memory through two 128-bit AXI4 master ports.
Requests are processed in the sequence of AMBA ACE Protocol Chapter 1,
section C1.5. A request is accepted at its port, ordered behind earlier
requests to its line, looked up in the filter, snooped at the holders where
needed, served from memory when no snooped cache supplies the data, and
completed toward the requester.

The requester ports carry a coherent protocol defined for this block. It uses
the transaction set and the cache-state model (UniqueClean, UniqueDirty,
SharedClean, SharedDirty) of AMBA ACE Protocol Chapter 1, sections C1.2.3 and
C1.4, with opcodes and encodings defined in ``sal_pkg``. No ACE compliance is
claimed.

The block has one clock (``i_clk``) and one synchronous active-low reset
(``i_rst_n``). A line is 64 bytes, carried as four 16-byte beats, and a
physical address is 40 bits.

1.1 Parameters
--------------

Table 1 lists the top-level parameters of ``sal_home_node`` and their values
in the three configurations built from the same design.

.. list-table:: Table 1. Parameters and configurations
   :header-rows: 1
   :widths: 24 36 12 14 14

   * - Parameter
     - Meaning
     - Full size (make synth)
     - Layout size (make pnr)
     - Proof size (make formal)
   * - ``NUM_CLUSTERS``
     - Cluster ports
     - 4
     - 4
     - 2
   * - ``NUM_IO_PORTS``
     - I/O ports
     - 3
     - 3
     - 1
   * - ``NUM_TRACKERS``
     - Transaction trackers
     - 64
     - 16
     - 4
   * - ``NUM_RESERVED``
     - Trackers that only writebacks and filter victims may take
     - 8
     - 4
     - 2
   * - ``NUM_VICTIM_RESERVED``
     - Of those, trackers that only filter victims may take
     - 2
     - 2
     - 1
   * - ``SF_SETS``
     - Filter sets. A line's set is its line address (address bits 6
       upward) modulo ``SF_SETS``, split over the two banks by set bit 0.
     - 2,048
     - 256
     - 4
   * - ``SF_WAYS``
     - Filter ways, a power of two (1 makes the filter direct-mapped)
     - 16
     - 16
     - 2, or 1 where a proof forces filter victims
   * - ``SNOOPS_IN_FLIGHT``
     - Snoops outstanding per cluster
     - 8
     - 8
     - 2
   * - ``MEM_READ_IDS``
     - AXI read IDs per memory port
     - 32
     - 32
     - 2
   * - ``MEM_WRITE_IDS``
     - AXI write IDs per memory port
     - 16
     - 16
     - 2
   * - ``WRITEBACK_LIMIT``
     - Writeback trackers while an older request waits (rule R4)
     - 6
     - 6
     - 1
   * - ``IO_LINE_LIMIT``
     - Requests per I/O port in one line queue (rule R6)
     - 1
     - 1
     - 1

Table 2 lists the fixed constants of ``sal_pkg`` that shape the ports. The
package also sets the upper bounds of the parameters (4 clusters, 8 requester
ports, 64 trackers).

.. list-table:: Table 2. Package constants
   :header-rows: 1
   :widths: 30 12 58

   * - Constant
     - Value
     - Use
   * - ``ADDR_WIDTH``
     - 40
     - Physical address bits on all channels
   * - ``DATA_WIDTH``
     - 128
     - Data bits per beat (16 bytes)
   * - ``STRB_WIDTH``
     - 16
     - Write strobes per beat
   * - ``BEATS_PER_LINE``
     - 4
     - Beats in a 64-byte line
   * - ``REQ_ID_WIDTH``
     - 8
     - Requester ID bits (AR, AW, R, B)
   * - ``MEM_ID_WIDTH``
     - 6
     - Memory port ID bits
   * - ``APB_ADDR_WIDTH``
     - 12
     - APB address bits
   * - ``APB_DATA_WIDTH``
     - 32
     - APB data bits

2 Ports and channels
====================

Requester ports are numbered as one list, clusters first. Cluster Cc is port
c and I/O port IOi is port ``NUM_CLUSTERS`` + i, so IO0 is port 4 at full size.
This number appears in the error log. Each requester signal is a packed array
with one element per port of its kind, element c for cluster Cc and element i
for IOi.

2.1 Clock, reset and interrupt
------------------------------

Table 3 lists the block-level signals.

.. list-table:: Table 3. Clock, reset and interrupt
   :header-rows: 1
   :widths: 20 8 12 60

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - Block clock, 425 MHz. All ports are synchronous to it.
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low (section 9)
   * - ``o_interrupt``
     - out
     - 1
     - Error interrupt, level, registered (section 10)

2.2 Cluster ports
-----------------

Table 4 lists the signals of a cluster port. Each signal is an array of
``NUM_CLUSTERS`` elements of the type shown. The payload types are given in
section 2.6.

.. list-table:: Table 4. Cluster port signals
   :header-rows: 1
   :widths: 24 8 14 54

   * - Signal
     - Dir
     - Type
     - Meaning
   * - ``i_cluster_ar_valid``
     - in
     - logic
     - Read address channel valid
   * - ``o_cluster_ar_ready``
     - out
     - logic
     - Read address channel ready
   * - ``i_cluster_ar``
     - in
     - ``sal_ar_t``
     - Read-channel request (reads, CleanUnique, MakeUnique, maintenance,
       DVM, barrier AR half)
   * - ``o_cluster_r_valid``
     - out
     - logic
     - Read data channel valid
   * - ``i_cluster_r_ready``
     - in
     - logic
     - Read data channel ready
   * - ``o_cluster_r``
     - out
     - ``sal_r_t``
     - Read data beat with its response bits
   * - ``i_cluster_aw_valid``
     - in
     - logic
     - Write address channel valid
   * - ``o_cluster_aw_ready``
     - out
     - logic
     - Write address channel ready
   * - ``i_cluster_aw``
     - in
     - ``sal_aw_t``
     - Write-channel request (writes, Evict, barrier AW half)
   * - ``i_cluster_w_valid``
     - in
     - logic
     - Write data channel valid
   * - ``o_cluster_w_ready``
     - out
     - logic
     - Write data channel ready
   * - ``i_cluster_w``
     - in
     - ``sal_w_t``
     - Write data beat
   * - ``o_cluster_b_valid``
     - out
     - logic
     - Write response valid
   * - ``i_cluster_b_ready``
     - in
     - logic
     - Write response ready
   * - ``o_cluster_b``
     - out
     - ``sal_b_t``
     - Write response
   * - ``o_cluster_ac_valid``
     - out
     - logic
     - Snoop address valid
   * - ``i_cluster_ac_ready``
     - in
     - logic
     - Snoop address ready
   * - ``o_cluster_ac``
     - out
     - ``sal_ac_t``
     - Snoop address and snoop opcode
   * - ``i_cluster_cr_valid``
     - in
     - logic
     - Snoop response valid
   * - ``o_cluster_cr_ready``
     - out
     - logic
     - Snoop response ready
   * - ``i_cluster_cr``
     - in
     - ``sal_cr_t``
     - Snoop response bits
   * - ``i_cluster_cd_valid``
     - in
     - logic
     - Snoop data valid
   * - ``o_cluster_cd_ready``
     - out
     - logic
     - Snoop data ready
   * - ``i_cluster_cd``
     - in
     - ``sal_cd_t``
     - Snoop data beat
   * - ``i_cluster_rack``
     - in
     - logic
     - Read acknowledge, one-cycle pulse
   * - ``i_cluster_wack``
     - in
     - logic
     - Write acknowledge, one-cycle pulse

2.3 I/O ports
-------------

Table 5 lists the signals of an I/O port. Each signal is an array of
``NUM_IO_PORTS`` elements. An I/O port has no snoop channels and no
acknowledges.

.. list-table:: Table 5. I/O port signals
   :header-rows: 1
   :widths: 24 8 14 54

   * - Signal
     - Dir
     - Type
     - Meaning
   * - ``i_io_ar_valid``, ``o_io_ar_ready``, ``i_io_ar``
     - in, out, in
     - logic, logic, ``sal_ar_t``
     - Read address channel
   * - ``o_io_r_valid``, ``i_io_r_ready``, ``o_io_r``
     - out, in, out
     - logic, logic, ``sal_r_t``
     - Read data channel
   * - ``i_io_aw_valid``, ``o_io_aw_ready``, ``i_io_aw``
     - in, out, in
     - logic, logic, ``sal_aw_t``
     - Write address channel
   * - ``i_io_w_valid``, ``o_io_w_ready``, ``i_io_w``
     - in, out, in
     - logic, logic, ``sal_w_t``
     - Write data channel
   * - ``o_io_b_valid``, ``i_io_b_ready``, ``o_io_b``
     - out, in, out
     - logic, logic, ``sal_b_t``
     - Write response channel

2.4 Memory ports
----------------

Table 6 lists the signals of the two AXI4 master ports. Each signal is an
array of two elements. Element b carries the accesses to lines whose line
address bit 0 (address bit 6) equals b.

.. list-table:: Table 6. Memory port signals
   :header-rows: 1
   :widths: 24 8 16 52

   * - Signal
     - Dir
     - Type
     - Meaning
   * - ``o_mem_ar_valid``, ``i_mem_ar_ready``, ``o_mem_ar``
     - out, in, out
     - logic, logic, ``sal_mem_ar_t``
     - Read address channel
   * - ``i_mem_r_valid``, ``o_mem_r_ready``, ``i_mem_r``
     - in, out, in
     - logic, logic, ``sal_mem_r_t``
     - Read data channel
   * - ``o_mem_aw_valid``, ``i_mem_aw_ready``, ``o_mem_aw``
     - out, in, out
     - logic, logic, ``sal_mem_aw_t``
     - Write address channel
   * - ``o_mem_w_valid``, ``i_mem_w_ready``, ``o_mem_w``
     - out, in, out
     - logic, logic, ``sal_mem_w_t``
     - Write data channel
   * - ``i_mem_b_valid``, ``o_mem_b_ready``, ``i_mem_b``
     - in, out, in
     - logic, logic, ``sal_mem_b_t``
     - Write response channel

2.5 APB register port
---------------------

Table 7 lists the APB slave signals. The slave runs on ``i_clk``.

.. list-table:: Table 7. APB signals
   :header-rows: 1
   :widths: 20 8 10 62

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``i_apb_psel``
     - in
     - 1
     - Select
   * - ``i_apb_penable``
     - in
     - 1
     - Access phase
   * - ``i_apb_pwrite``
     - in
     - 1
     - Write when 1
   * - ``i_apb_paddr``
     - in
     - 12
     - Byte offset of the register
   * - ``i_apb_pwdata``
     - in
     - 32
     - Write data
   * - ``o_apb_prdata``
     - out
     - 32
     - Read data
   * - ``o_apb_pready``
     - out
     - 1
     - High in the access phase outside reset (no wait states)
   * - ``o_apb_pslverr``
     - out
     - 1
     - Error on an unmapped offset or a write to a read-only register

2.6 Channel payloads
--------------------

Table 8 gives the fields of each payload type with their bit positions in the
packed structure.

.. list-table:: Table 8. Payload fields
   :header-rows: 1
   :widths: 18 10 72

   * - Type
     - Bits
     - Fields
   * - ``sal_ar_t``, ``sal_aw_t``
     - 68
     - id [67:60], addr [59:20], len [19:12], size [11:9], burst [8:7],
       opcode [6:2], domain [1:0]
   * - ``sal_w_t``, ``sal_mem_w_t``
     - 145
     - data [144:17], strb [16:1], last [0]
   * - ``sal_r_t``
     - 141
     - id [140:133], data [132:5], resp [4:1] (IsShared [4], PassDirty [3],
       response [2:1]), last [0]
   * - ``sal_b_t``
     - 10
     - id [9:2], resp [1:0]
   * - ``sal_ac_t``
     - 44
     - addr [43:4], snoop [3:0]
   * - ``sal_cr_t``
     - 5
     - WasUnique [4], IsShared [3], PassDirty [2], Error [1],
       DataTransfer [0]
   * - ``sal_cd_t``
     - 129
     - data [128:1], last [0]
   * - ``sal_mem_ar_t``, ``sal_mem_aw_t``
     - 59
     - id [58:53], addr [52:13], len [12:5], size [4:2], burst [1:0]
   * - ``sal_mem_r_t``
     - 137
     - id [136:131], data [130:3], resp [2:1], last [0]
   * - ``sal_mem_b_t``
     - 8
     - id [7:2], resp [1:0]

2.7 Encodings
-------------

Table 9 gives the request opcodes, the channel each is sent on, the ports that
may send it, its W beats and its response. Any other value, and an opcode
sent on the other channel, counts as an unknown opcode. A barrier is sent as
two halves with the same opcode, one on AR and one on AW.

.. list-table:: Table 9. Request opcodes
   :header-rows: 1
   :widths: 26 8 10 12 14 30

   * - Opcode
     - Value
     - Channel
     - Ports
     - W beats
     - Response
   * - ReadNoSnoop
     - 0x00
     - AR
     - all
     - none
     - R, len + 1 beats
   * - ReadOnce
     - 0x01
     - AR
     - all
     - none
     - R, len + 1 beats
   * - ReadClean
     - 0x02
     - AR
     - clusters
     - none
     - R, len + 1 beats
   * - ReadNotSharedDirty
     - 0x03
     - AR
     - clusters
     - none
     - R, len + 1 beats
   * - ReadShared
     - 0x04
     - AR
     - clusters
     - none
     - R, len + 1 beats
   * - ReadUnique
     - 0x05
     - AR
     - clusters
     - none
     - R, len + 1 beats
   * - CleanUnique
     - 0x06
     - AR
     - clusters
     - none
     - R, one dataless beat, or four data beats under race rule 2
   * - MakeUnique
     - 0x07
     - AR
     - clusters
     - none
     - R, one dataless beat
   * - CleanShared
     - 0x08
     - AR
     - all
     - none
     - R, one dataless beat
   * - CleanInvalid
     - 0x09
     - AR
     - all
     - none
     - R, one dataless beat
   * - MakeInvalid
     - 0x0A
     - AR
     - all
     - none
     - R, one dataless beat
   * - DVM message
     - 0x0C
     - AR
     - clusters
     - none
     - R, one dataless beat
   * - DVM Sync
     - 0x0D
     - AR
     - clusters
     - none
     - R, one dataless beat
   * - DVM Complete
     - 0x0E
     - AR
     - clusters
     - none
     - R, one dataless beat
   * - WriteNoSnoop
     - 0x10
     - AW
     - all
     - len + 1
     - B
   * - WriteUnique
     - 0x11
     - AW
     - all
     - len + 1
     - B
   * - WriteLineUnique
     - 0x12
     - AW
     - all
     - 4
     - B
   * - WriteBack
     - 0x13
     - AW
     - clusters
     - len + 1
     - B
   * - WriteClean
     - 0x14
     - AW
     - clusters
     - len + 1
     - B
   * - WriteEvict
     - 0x15
     - AW
     - clusters
     - len + 1
     - B
   * - Evict
     - 0x16
     - AW
     - clusters
     - none
     - B
   * - Memory barrier
     - 0x18
     - AR and AW
     - all
     - none
     - R on the AR half, B on the AW half
   * - Synchronization barrier
     - 0x19
     - AR and AW
     - all
     - none
     - R on the AR half, B on the AW half

Table 10 gives the snoop opcodes on AC and the requests that send each.

.. list-table:: Table 10. Snoop opcodes
   :header-rows: 1
   :widths: 34 8 58

   * - Snoop opcode
     - Value
     - Sent for
   * - ``SNP_READ_ONCE``
     - 0x0
     - ReadOnce
   * - ``SNP_READ_CLEAN``
     - 0x1
     - ReadClean
   * - ``SNP_READ_NOT_SHARED_DIRTY``
     - 0x2
     - ReadNotSharedDirty
   * - ``SNP_READ_SHARED``
     - 0x3
     - ReadShared
   * - ``SNP_READ_UNIQUE``
     - 0x4
     - ReadUnique, CleanUnique performed as ReadUnique (race rule 2)
   * - ``SNP_CLEAN_SHARED``
     - 0x5
     - CleanShared
   * - ``SNP_CLEAN_INVALID``
     - 0x6
     - CleanInvalid, CleanUnique, WriteUnique, filter victims
   * - ``SNP_MAKE_INVALID``
     - 0x7
     - MakeInvalid, MakeUnique, WriteLineUnique
   * - ``SNP_DVM_MESSAGE``
     - 0x8
     - A DVM message forwarded to the other clusters
   * - ``SNP_DVM_SYNC``
     - 0x9
     - A DVM Sync forwarded to the other clusters
   * - ``SNP_DVM_COMPLETE``
     - 0xA
     - DVM Complete sent to the cluster that issued a DVM Sync

Table 11 gives the shareability domains and the requests that may carry each.
Inner and outer are treated alike, because all clusters belong to both.
Barriers and DVM requests may carry any domain, and barriers are handled at
system domain.

.. list-table:: Table 11. Domains
   :header-rows: 1
   :widths: 26 8 66

   * - Domain
     - Value
     - Allowed for
   * - Non-shareable
     - 0
     - ReadNoSnoop, WriteNoSnoop
   * - Inner
     - 1
     - Coherent, writeback and maintenance requests
   * - Outer
     - 2
     - Coherent, writeback and maintenance requests
   * - System
     - 3
     - ReadNoSnoop, WriteNoSnoop, CleanShared, CleanInvalid, MakeInvalid

Table 12 gives the R response bits. The block never returns EXOKAY or DECERR
on a requester port, and the B response uses the same two-bit codes.

.. list-table:: Table 12. R and B response bits
   :header-rows: 1
   :widths: 24 14 62

   * - Field
     - Bits
     - Meaning
   * - IsShared
     - RRESP[3]
     - Another cluster may hold the line after this response (section 4.1)
   * - PassDirty
     - RRESP[2]
     - The requester takes over the duty to write the line back
   * - Response
     - RRESP[1:0], BRESP[1:0]
     - OKAY (0) or SLVERR (2)

Table 13 gives the snoop response bits on CR and how the block uses them.

.. list-table:: Table 13. Snoop response bits
   :header-rows: 1
   :widths: 20 10 70

   * - Bit
     - Position
     - Meaning
   * - DataTransfer
     - 0
     - A four-beat CD burst follows for this snoop
   * - Error
     - 1
     - The snooped cache had an error, passed to the requester and logged
   * - PassDirty
     - 2
     - The data is dirty and the home takes over the write-back duty. Only
       valid with DataTransfer.
   * - IsShared
     - 3
     - The snooped cache keeps a copy
   * - WasUnique
     - 4
     - The snooped cache held the line in a unique state

IsShared and WasUnique from CR do not change the granted state, which is
decided from the filter (section 4.1).

2.8 Channel rules
-----------------

All channels follow the AXI4 valid and ready rules, on the inputs and on the
outputs of the block. The requester protocol adds these rules:

1. A line request is an INCR burst of 16-byte beats (size 4) that stays
   within its 64-byte line. The first beat is address bits 5:4, the burst
   has len + 1 beats, and first beat + len must not exceed 3. Address bits
   3:0 are ignored. Barriers and DVM requests are not checked for burst,
   size or length.
2. A read response returns the beats from the first to the last in increasing
   order, with RLAST on the last. A dataless response is one beat with RLAST
   set, and its data is undefined. A refused read gets ARLEN + 1 dataless
   beats instead (section 8). The beats of two responses are never
   interleaved on one port.
3. A write carries the W beats given in Table 9, with strobes marking the
   bytes written. Evict and barriers carry no W beats, and an AW with an
   unknown opcode carries len + 1. W beats follow the order of their AW
   requests and may arrive before their AW.
4. A cluster pulses RACK for one cycle for each R handshake with RLAST, and
   WACK for one cycle for each B handshake, in handshake order on each
   channel and no earlier than the cycle after the handshake. This includes
   dataless, barrier, DVM and error responses.
5. A cluster returns CR in AC order and CD bursts in CR order, one four-beat
   burst for each CR with DataTransfer set. The CR of a snoop is returned no
   later than the first beat of its CD burst.
6. The block keeps at most ``SNOOPS_IN_FLIGHT`` snoops outstanding per
   cluster. A snoop is outstanding from its AC handshake until its CR and,
   with DataTransfer, its last CD beat.

For a line snoop, AC carries the line address with the beat field (address
bits 5:4) set to the first beat the requester asked for. That is the
requester's first beat for ReadOnce, ReadClean, ReadNotSharedDirty, ReadShared
and ReadUnique, and beat 0 for all other snoops. The CD burst always returns
the whole line, starting at the AC beat and wrapping. Table 14 gives the beat
order. A DVM snoop carries the DVM payload in its address, and the address of
a ``SNP_DVM_COMPLETE`` snoop must be ignored.

.. list-table:: Table 14. CD beat order
   :header-rows: 1
   :widths: 30 70

   * - AC beat (address bits 5:4)
     - CD beats in order
   * - 0
     - 0, 1, 2, 3
   * - 1
     - 1, 2, 3, 0
   * - 2
     - 2, 3, 0, 1
   * - 3
     - 3, 0, 1, 2

On the memory ports a read is always a whole line, address
{line, 6'b0}, len 3, size 4, INCR. A write has address
{line, first beat, 4'b0}, len last beat minus first beat, size 4, INCR, and
carries strobes. Each port uses read IDs 0 to ``MEM_READ_IDS`` - 1 and write
IDs 0 to ``MEM_WRITE_IDS`` - 1, and never reuses an ID before its response.
A request has at most one memory read outstanding, so read IDs from
``NUM_TRACKERS`` upward are never used.
As AXI4 allows, memory may return different IDs out of order and may
interleave their read beats. Any response other than OKAY is an error.

3 Requester rules
=================

The block relies on the following rules, which all requesters obey. The
testbench models obey them and check them on their traffic.

1. **Independence.** A requester answers snoops (AC, CR, CD), sends
   acknowledges, takes R and B beats and supplies the W beats of each AW it
   has issued without waiting on any of its requests.
2. **One request per line.** A cluster has at most one outstanding request
   per line, counted from its AR or AW handshake until it sends the
   acknowledge of the response. I/O ports have no such limit (rule R6 holds
   them in the block).
3. **Writeback keeps the line.** A cluster with a WriteBack, WriteClean,
   WriteEvict or Evict outstanding keeps the line until that request's B and
   answers snoops to the line as if the request had not been issued (race
   rule 1).
4. **CleanUnique keeps the copy.** A cluster with a CleanUnique outstanding
   keeps its copy on any snoop that does not invalidate, that is on
   ``SNP_READ_ONCE``, ``SNP_READ_CLEAN``, ``SNP_READ_NOT_SHARED_DIRTY``,
   ``SNP_READ_SHARED`` and ``SNP_CLEAN_SHARED`` (race rule 2).
5. **Issue states.** A cluster issues each request only from the states in
   Table 15.
6. **Snoop answers.** A cluster answers each snoop as Table 16 allows.
7. **Whole lines.** ReadClean, ReadNotSharedDirty, ReadShared and ReadUnique
   ask for the whole line (beat 0, len 3), and WriteLineUnique carries the
   whole line with all strobes set. Dataless, barrier and DVM requests carry
   len 0. The block does not check this rule.
8. **Barriers.** A requester sends a barrier on both AR and AW and issues no
   further request until both halves have been answered (AMBA ACE Protocol
   Chapter 1, section C1.6.2), except that a cluster may send DVM Complete
   while its barrier is outstanding. It has at most one barrier outstanding
   per channel.
9. **DVM.** A cluster has at most one DVM Sync outstanding. A Sync is
   outstanding until both the CR handshake of its ``SNP_DVM_COMPLETE`` snoop
   and its own R handshake have taken place, so a cluster waits for both
   before it sends another Sync (section 4.8). A cluster that receives
   ``SNP_DVM_SYNC`` sends DVM Complete on its AR once the operations the Sync
   covers are done, and sends its DVM Completes in the order in which the
   ``SNP_DVM_SYNC`` snoops arrived.
   A DVM request uses an ID that no outstanding read of the port uses,
   because DVM responses are not ordered with line requests. The same holds
   for each half of a barrier on its own channel.
10. **Reset.** Requesters are reset with the block (section 9).
11. **No store while outstanding.** A cluster does not write its copy of a
    line while it has a request outstanding on that line.
12. **WriteUnique from a holder.** A cluster that keeps its copy across its
    own WriteUnique merges the written bytes into that copy when the B
    arrives.

Table 15 gives the states from which a cluster may issue each request. I/O
ports hold no copies.

.. list-table:: Table 15. Cluster issue states
   :header-rows: 1
   :widths: 40 60

   * - Request
     - Line state in the issuing cluster
   * - ReadClean, ReadNotSharedDirty, ReadShared, ReadUnique, ReadOnce
     - Invalid
   * - CleanUnique
     - SharedClean, SharedDirty
   * - MakeUnique, WriteUnique, WriteLineUnique
     - Invalid, SharedClean
   * - WriteBack, WriteClean
     - UniqueDirty, SharedDirty
   * - WriteEvict
     - UniqueClean
   * - Evict
     - UniqueClean, SharedClean
   * - ReadNoSnoop, WriteNoSnoop
     - Invalid (non-shareable or system addresses are not cached)
   * - CleanShared, CleanInvalid, MakeInvalid
     - Any. The requester maintains its copy (AMBA ACE Protocol Chapter 1,
       section C1.4.4).

Table 16 gives the legal answers to each snoop, following AMBA ACE Protocol
Chapter 1, sections C1.2.3 and C1.4. PassDirty is set only with data from a
dirty line.

.. list-table:: Table 16. Legal snoop answers
   :header-rows: 1
   :widths: 28 36 36

   * - Snoop
     - Clean line
     - Dirty line
   * - ``SNP_READ_ONCE``
     - Data optional. Unchanged, SharedClean or Invalid.
     - Data required. Without PassDirty, unchanged or SharedDirty. With
       PassDirty, SharedClean or Invalid.
   * - ``SNP_READ_CLEAN``, ``SNP_READ_NOT_SHARED_DIRTY``,
       ``SNP_READ_SHARED``
     - Data optional. SharedClean or Invalid.
     - Data required. Without PassDirty, SharedDirty. With PassDirty,
       SharedClean or Invalid.
   * - ``SNP_READ_UNIQUE``, ``SNP_CLEAN_INVALID``
     - Data optional. Invalid.
     - Data with PassDirty. Invalid.
   * - ``SNP_CLEAN_SHARED``
     - No data needed. Unchanged, SharedClean or Invalid.
     - Data with PassDirty. UniqueClean (from UniqueDirty only), SharedClean
       or Invalid.
   * - ``SNP_MAKE_INVALID``
     - No data. Invalid.
     - No data. Invalid.
   * - ``SNP_DVM_MESSAGE``, ``SNP_DVM_SYNC``, ``SNP_DVM_COMPLETE``
     - No data, no line state
     - No data, no line state

Rules 3 and 4 take precedence over Table 16 for the line concerned.

Table 17 lists what the testbench checks on the block's side of these rules.

.. list-table:: Table 17. Checks made by the testbench models
   :header-rows: 1
   :widths: 60 40

   * - Check
     - Made by
   * - Each AC carries a snoop opcode of Table 10
     - Cluster model
   * - No snoop arrives for a line between the cluster's response on it and
       its acknowledge, unless the request was refused (section 5.5)
     - Cluster model
   * - No more than ``SNOOPS_IN_FLIGHT`` snoops are outstanding, and
       ``SNP_DVM_COMPLETE`` arrives only while the cluster has a Sync
       outstanding
     - Cluster model
   * - Each request gets one response, and same-ID responses come in
       request order
     - Reference model
   * - Granted states are legal (IsShared 0 only when no other cache holds a
       copy, PassDirty only where Table 19 allows it, one dirty owner)
     - Reference model
   * - Each data beat equals the latest value of its bytes
     - Golden memory model
   * - Each memory access uses the port of its line, and each read is a whole
       line
     - Memory model

4 Transactions
==============

4.1 Common rules
----------------

*Holders* are the clusters that the filter marks present for the line, that
are in the domain (section 10.3) and that are not the requester. *Others* are
all clusters in the domain but the requester. In filter mode a request snoops
the holders, and in broadcast mode it snoops the others. The requester itself
is never snooped.

**One-holder rule.** In filter mode, a ReadOnce, ReadClean,
ReadNotSharedDirty or ReadShared whose filter entry has the unique hint clear
snoops one holder first, chosen by the block. If that holder returns no data,
the remaining holders are snooped together. Other snooping requests, and all
requests in broadcast mode, snoop all their targets at once.

**Memory reads.** A read with no targets reads memory at once. A read with
targets reads memory only when no snoop returned data, after all snoop
responses are in. The first data-carrying snoop response supplies the data.
Dirty data that the requester may not take, whether from that response or a
later one, is written to memory as a posted write.

**Granted state.** For ReadClean, ReadNotSharedDirty and ReadShared, IsShared
is decided at the filter update from the clusters then in the domain. It is 1
when another of them is still marked present after the update, so a cluster
whose snoop is later dropped because it has left the domain (section 10.3,
step 3) still counts. IsShared is 0 in all other responses. The filter
over-approximates, so IsShared can be 1 when no other cache holds the line.
PassDirty is 1 only when the forwarded snoop response passed dirty data and
the request is ReadShared, ReadUnique or a CleanUnique performed as
ReadUnique.

**Response timing.** The first R beats are sent as soon as their data is in
the block. The last R beat, a dataless R and a B are sent only after all
snoop responses of the request have been collated. The responses of a port
start on its R channel in the order in which they were queued for it. A
response that still waits for data or for snoop responses starts only while it
is the only response queued for that channel (section 6.2).

**Rule R1.** No request releases its line until the memory port has taken the
AW and all W beats of each write the request owes, whatever R handshake or
acknowledge has arrived. For a write whose B the request waits for, the line
is held until that B.

**Release and free.** Table 18 gives when a request releases its line to the
next request in the line queue and when its tracker is freed. Rule R1 applies
throughout.

.. list-table:: Table 18. Line release and tracker free
   :header-rows: 1
   :widths: 34 33 33

   * - Request
     - Line released
     - Tracker freed
   * - Any cluster request
     - At the acknowledge (RACK or WACK)
     - At the acknowledge, but not before memory has returned all four
       beats of any line read it made
   * - I/O read or dataless request
     - At the R handshake with RLAST
     - At the R handshake with RLAST, but not before memory has returned
       all four beats of any line read it made
   * - I/O write
     - When its snoops are collated and its memory write has been taken
     - At the B handshake
   * - Filter victim
     - When its snoops are collated and its dirty data write has been taken
     - With the line

A tracker and its line are also held until every beat that memory has
returned for the request and every CD beat of its snoops is written to the
line buffer. A beat that waits for its bank slot would otherwise land in the
row of the tracker's next request. The hold lasts at most one bank slot wait
(section 6.2).

4.2 Coherent reads
------------------

Table 19 gives the behaviour of the coherent reads.

.. list-table:: Table 19. Coherent reads
   :header-rows: 1
   :widths: 16 17 17 17 17 16

   * -
     - ReadOnce
     - ReadClean
     - ReadNotSharedDirty
     - ReadShared
     - ReadUnique
   * - Snoop
     - ``SNP_READ_ONCE``
     - ``SNP_READ_CLEAN``
     - ``SNP_READ_NOT_SHARED_DIRTY``
     - ``SNP_READ_SHARED``
     - ``SNP_READ_UNIQUE``
   * - Filter mode
     - Holders, one-holder rule
     - Holders, one-holder rule
     - Holders, one-holder rule
     - Holders, one-holder rule
     - Holders at once
   * - Broadcast mode
     - Others
     - Others
     - Others
     - Others
     - Others
   * - IsShared
     - 0
     - As 4.1
     - As 4.1
     - As 4.1
     - 0
   * - PassDirty
     - 0
     - 0
     - 0
     - As 4.1
     - As 4.1
   * - Filter update
     - Unchanged
     - Requester added, unique hint set when there are no holders
     - Requester added, unique hint set when there are no holders
     - Requester added, unique hint set when there are no holders
     - Requester alone, unique hint set
   * - Memory
     - Read when no snoop returns data. Dirty data posted.
     - Read when no snoop returns data. Dirty data posted.
     - Read when no snoop returns data. Dirty data posted.
     - Read when no snoop returns data. Dirty data of a second response
       posted.
     - Read when no snoop returns data. Dirty data of a second response
       posted.
   * - Response
     - R, the beats asked for
     - R, the beats asked for
     - R, the beats asked for
     - R, the beats asked for
     - R, the beats asked for

A ReadOnce returns a value of the line that was the latest at some moment
after its filter lookup. The requester keeps no copy, so a later write to the
line can complete while the ReadOnce data is still being returned.

4.3 Dataless coherent requests
------------------------------

Table 20 gives the behaviour of CleanUnique and MakeUnique. A CleanUnique whose
requester is no longer marked present is performed as a ReadUnique (race
rule 2).

.. list-table:: Table 20. CleanUnique and MakeUnique
   :header-rows: 1
   :widths: 20 40 40

   * -
     - CleanUnique
     - MakeUnique
   * - Snoop
     - ``SNP_CLEAN_INVALID``, or ``SNP_READ_UNIQUE`` when performed as
       ReadUnique
     - ``SNP_MAKE_INVALID``
   * - Filter mode
     - Holders at once
     - Holders at once
   * - Broadcast mode
     - Others
     - Others
   * - IsShared
     - 0
     - 0
   * - PassDirty
     - 0, or as 4.1 when performed as ReadUnique
     - 0
   * - Filter update
     - Requester alone, unique hint set
     - Requester alone, unique hint set
   * - Memory
     - Dirty data from the snoops posted. As ReadUnique when performed as
       ReadUnique.
     - None
   * - Response
     - One dataless R beat, sent once any dirty data write has been taken.
       When performed as ReadUnique, four R beats (beats 0 to 3 in order).
     - One dataless R beat

4.4 Cache maintenance
---------------------

Table 21 gives the behaviour of the maintenance requests. Their data, when a
snooped cache returns any, is never forwarded to the requester.

.. list-table:: Table 21. Cache maintenance
   :header-rows: 1
   :widths: 16 28 28 28

   * -
     - CleanShared
     - CleanInvalid
     - MakeInvalid
   * - Snoop
     - ``SNP_CLEAN_SHARED``
     - ``SNP_CLEAN_INVALID``
     - ``SNP_MAKE_INVALID``
   * - Filter mode
     - Holders at once
     - Holders at once
     - Holders at once
   * - Broadcast mode
     - Others
     - Others
     - Others
   * - IsShared, PassDirty
     - 0, 0
     - 0, 0
     - 0, 0
   * - Filter update
     - Unchanged
     - All presence bits but the requester's cleared, unique hint unchanged
     - All presence bits but the requester's cleared, unique hint unchanged
   * - Memory
     - Dirty data written, B awaited
     - Dirty data written, B awaited
     - None
   * - Response
     - One dataless R beat after the B of any dirty write
     - One dataless R beat after the B of any dirty write
     - One dataless R beat

4.5 Coherent writes
-------------------

Table 22 gives the behaviour of WriteUnique and WriteLineUnique. W data is
merged into the line under its strobes, and snoop data under the bytes that W
data did not write, so the result does not depend on which arrives first.

.. list-table:: Table 22. WriteUnique and WriteLineUnique
   :header-rows: 1
   :widths: 20 40 40

   * -
     - WriteUnique
     - WriteLineUnique
   * - Snoop
     - ``SNP_CLEAN_INVALID``
     - ``SNP_MAKE_INVALID``
   * - Filter mode
     - Holders at once
     - Holders at once
   * - Broadcast mode
     - Others
     - Others
   * - Filter update (rule R2)
     - All presence bits but the requester's cleared, the requester's bit
       left as it was, unique hint cleared
     - All presence bits but the requester's cleared, the requester's bit
       left as it was, unique hint cleared
   * - Memory
     - The merged whole line when snoop data arrived, otherwise the W beats
       with their strobes. B awaited.
     - The W beats. B awaited.
   * - Response
     - B with the memory status
     - B with the memory status

Rule R2 is stated in the filter update row. An I/O requester has no presence
bit, so its WriteUnique and WriteLineUnique free the entry.

4.6 Writebacks
--------------

Table 23 gives the behaviour of the four writebacks. None of them snoops. The
presence check is race rule 1.

.. list-table:: Table 23. Writebacks
   :header-rows: 1
   :widths: 16 24 24 18 18

   * -
     - WriteBack
     - WriteClean
     - WriteEvict
     - Evict
   * - Filter update
     - Requester's bit cleared
     - Unchanged
     - Requester's bit cleared
     - Requester's bit cleared
   * - Memory, bit set
     - W beats written, B awaited
     - W beats written, B awaited
     - None, the data is dropped
     - None
   * - Memory, bit clear
     - None, the data is dropped
     - None, the data is dropped
     - None, the data is dropped
     - None
   * - Response
     - B with the memory status, OKAY when the bit was clear
     - B with the memory status, OKAY when the bit was clear
     - B, OKAY
     - B, OKAY

4.7 Non-snooping requests
-------------------------

Table 24 gives the behaviour of ReadNoSnoop and WriteNoSnoop. They make no
filter op and no snoop, and they are ordered at their line like other line
requests.

.. list-table:: Table 24. Non-snooping requests
   :header-rows: 1
   :widths: 20 40 40

   * -
     - ReadNoSnoop
     - WriteNoSnoop
   * - Memory
     - Line read
     - W beats written with their strobes, B awaited
   * - Response
     - R, the beats asked for, IsShared 0, PassDirty 0
     - B with the memory status

4.8 Barriers and DVM
--------------------

Table 25 gives the behaviour of barriers and DVM requests. They use no tracker
and are not ordered at any line. A cluster acknowledges each of their
responses like any other.

.. list-table:: Table 25. Barriers and DVM
   :header-rows: 1
   :widths: 22 78

   * - Request
     - Behaviour
   * - Memory barrier
     - Each half is answered on its channel once all requests that the port
       issued before it have sent their responses. These include a half of
       an earlier barrier on the other channel, but not the other half of
       its own barrier. Halves pair in their order of arrival at sal_mbd,
       refused halves included. Where the port has sent more halves on one
       channel than on the other (requester rule 8 broken), a half may also
       wait for the other half of its own barrier.
   * - Synchronization barrier
     - As a memory barrier, and each half also waits for the memory B of
       every posted write owed by the requests that the port issued before
       it. It may also wait for posted writes of other ports and of filter
       victims that are outstanding when it reaches sal_mbd, at most
       ``t_B`` after its handshake (section 6.4), but never for a posted
       write that another port or a victim comes to owe later.
   * - DVM message
     - Sent as ``SNP_DVM_MESSAGE`` to the others. One dataless R beat follows
       once all CRs are in.
   * - DVM Sync
     - Sent as ``SNP_DVM_SYNC`` to the others. One dataless R beat follows
       once all CRs are in. When all targets have sent DVM Complete,
       ``SNP_DVM_COMPLETE`` is sent to the originator, which answers with a
       CR.
   * - DVM Complete
     - Completes the Sync whose ``SNP_DVM_SYNC`` reached this cluster first,
       in the AC order of the cluster, among the Syncs that still wait for
       it. One dataless R beat follows.

The target set of a DVM message or Sync is fixed when it is forwarded. A
target that leaves the domain later still answers what it was sent. A target
completes the Syncs in its own AC order, so that each DVM Complete follows the
DVM messages that the target received ahead of that Sync. The snoop engine
takes one DVM job at a time, into the snoop queues of all its targets at once,
so every cluster receives the DVM snoops in the order in which the jobs were
taken.
When no other cluster is in the domain, the R beat and, for a Sync, the DVM
Complete snoop follow without waiting. A DVM message or Sync that a cluster
sends while its own barrier is outstanding breaks requester rule 8, and its R
beat then follows the answers of the barrier halves that were outstanding when
it reached sal_mbd.

A Sync stops counting against its originator at the later of the CR handshake
of its ``SNP_DVM_COMPLETE`` snoop and the R handshake of the Sync, whatever
other DVM snoops are still outstanding (requester rule 9). Call that cycle
``E``. A new Sync from that cluster whose AR handshake is at ``E`` or later is
accepted. sal_mbd decides on the new Sync when it arrives there, between 3 and
``t_B`` cycles after its handshake (section 6.4), so a Sync handshaken shortly
before ``E`` may be accepted or refused, and the outcome is free. The window
is the ``t_B - 2`` cycles before ``E``, which is 16 cycles at full size. The
snoop engine reports the CR of a ``SNP_DVM_COMPLETE`` snoop to sal_mbd from a
register, and an R handshake also reaches sal_mbd a cycle late, so the window
is the same whichever event is ``E``. A Sync to be refused also waits in
sal_mbd until the one error register of sal_mbd is free, and the window grows
by that wait, which arises only while second barriers or Syncs of other ports
are refused at the same time. A Sync that reaches the sal_mbd register of its
port behind earlier DVM messages of its own cluster, which wait there for
their records, is decided only when they have been taken, up to ``D`` later
(section 6.4), and the window grows by that wait too. With no
other request at the ingress and no other refusal the window shrinks to the 1
cycle before ``E``. A Sync handshaken before the window gets SLVERR as a
second outstanding Sync (Table 29).

4.9 Filter victims
------------------

An allocating lookup that finds its set full replaces an entry and makes a
filter victim for the replaced line. An entry whose marked clusters are all
out of the domain counts as free and makes no victim. The victim sends
``SNP_CLEAN_INVALID`` with AC beat 0 to the in-domain clusters marked in the
replaced entry, in both modes, and writes any dirty data to memory as a posted
write. It sends no response. Section 5.6 gives its place in the line queue.

5 Ordering
==========

5.1 Line serialization
----------------------

All requests except barriers and DVM are serialized at their 64-byte line. At
most one request per line is active at a time, and only the active request
looks up the filter, snoops or accesses memory for the line. Requests to one
line are served in admission order. A request releases its line as Table 18
gives.

5.2 Admission order
-------------------

Requests are admitted from the address registers of the ports one per cycle,
oldest handshake first among those that can go, and each joins the tail of
its line queue. Requests to one line that are not held by rule R6 are
admitted in the order of their handshakes, across all ports and both
channels, and the order of those handshaken in the same cycle is free. A
request that waits for a tracker therefore keeps its place in its line, and a
writeback to that line waits behind it even where a reserved tracker would
take the writeback. Requests to other lines may pass it, a writeback within
rule R4.

A request held by rule R6 keeps no place in the line order. Requests of other
ports to its line are admitted and served ahead of it while it is held, and
none of them waits at the ingress behind it. Once its own port's request on
the line releases the line, the held request is admitted at the tail of the
line queue like a new arrival. Requests of one port to one line are still
served in the order of their handshakes, because the port holds one address
request at a time (rule R7). Of an AR and an AW handshaken in the same cycle,
the AR goes first. Same-ID order (section 5.3) is not changed by these rules.

5.3 Same-ID order
-----------------

Requests with the same port, channel and ID get their responses in request
order. They are admitted at once and may do their coherence work in any order,
within rule R3. Responses to requests with different IDs, or on different
channels, may come in any order.

5.4 Memory order
----------------

A memory port holds a read or a write of a line while an earlier write to that
line has not received its B. Requests of one line leave the port in the order
in which the port took them, so a held request also holds every later request
of its line. Requests of different lines are not ordered. A request may pass
an older one of another line that waits for a B or for a free ID, and among
the requests free to leave, the oldest goes first on AR and on AW. Each port
holds up to four waiting requests. Together with rule R1, a read of a line
always returns the data of all writes to that line issued before it,
including posted writes of dirty data.

5.5 Acknowledge hold
--------------------

A cluster request keeps its line until its acknowledge. The block therefore
never snoops a cluster for a line between the cluster's response on it and the
acknowledge. A refused request (section 8) is not placed in its line queue and
holds no line, so snoops to the line may arrive between its response and its
acknowledge.

5.6 Cases that meet on one line or resource
-------------------------------------------

Table 26 gives the outcome wherever two operations can meet on one line or one
resource.

.. list-table:: Table 26. Meeting cases
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Two requests to one line
     - The later one does nothing visible until the earlier one releases the
       line, then sees its effect. Which one is later follows section 5.2.
   * - Request held by rule R6 and requests of other ports to its line
     - The others are admitted while it is held and are served before it. It
       is admitted at the tail of the line queue once its own port's request
       on the line releases the line.
   * - Requests of one port to one line
     - Served in the order of their handshakes
   * - Filter victim and a request on its line, the line's active request
       already started
     - The victim is placed directly behind the active request and is served
       before the requests still queued on the line. A request has started
       once it has made a filter op that did not retry, or issued a snoop or
       memory access. ReadNoSnoop and WriteNoSnoop start when they become
       active.
   * - Filter victim and a request on its line, not yet started
     - The victim is placed ahead of it, and the request waits behind the
       victim. The request then finds no entry and allocates again.
   * - Writeback and a snoop to the same line
     - Race rule 1
   * - CleanUnique whose copy was invalidated while it waited
     - Race rule 2
   * - Posted write and a later read of the line
     - The read waits at the memory port for the write's B and returns the
       written data.
   * - Two writes to one line at the memory port
     - Issued in order, the second after the B of the first
   * - Requests of different lines at the memory port
     - Free. One that waits for a B or a free ID does not hold the other.
   * - Barrier and earlier requests of the port
     - Each half is answered after all earlier requests have sent their
       responses. A synchronization barrier also waits for the B of the
       posted writes owed by those requests.
   * - Barrier and requests of other ports
     - Free. A barrier orders only the requests of its port.
   * - Synchronization barrier and posted writes of other ports or of filter
       victims
     - Those outstanding when it reaches sal_mbd may hold it. Those owed
       later never do.
   * - Barrier or DVM request and barrier or DVM requests of other ports
     - Free. A request of one port is answered after earlier barrier and DVM
       requests of its own port only. It shares the barrier and DVM register
       of the ingress, the DVM job slots of the snoop engine and the error
       register of sal_mbd with the other ports, and section 6.4 bounds those
       waits.
   * - DVM requests of one cluster
     - Taken by sal_mbd in handshake order. A DVM message waits for the R
       handshake of the previous message of the cluster, and later DVM
       requests of the cluster wait behind it. DVM Completes are answered in
       arrival order (section 6.4).
   * - Syncs of two clusters with a common target
     - Every target receives their ``SNP_DVM_SYNC`` snoops in the same
       order, and its first DVM Complete completes the Sync whose snoop it
       received first.
   * - DVM Complete and a barrier of its own cluster
     - The DVM Complete is taken and answered while the barrier waits
       (requester rule 8).
   * - Second Sync of a cluster near the end of its first Sync
     - Section 4.8 gives the cycles in which it is accepted, refused, or
       either.
   * - DVM Sync and a cluster that drains
     - The cluster stays in the domain until it has answered what it was
       sent, and its Drained bit stays 0 while a Sync waits for its DVM
       Complete. A Sync it issued itself keeps it in the domain (rule R5).
   * - Same-ID requests to different lines
     - Responses in request order. Snoops and memory accesses may come in
       any order, but none starts before its ID predecessor has started.
   * - Requests with different IDs
     - Free
   * - DVM messages and line requests
     - Free
   * - Mode change with traffic in flight
     - A filter op that reads its row after the APB write completes uses the
       new mode. Ops already looked up keep their targets. No flush is
       needed, because the filter is kept the same way in both modes.
   * - Coherence enable cleared with traffic in flight
     - Requests already admitted complete normally. Section 10.3 gives the
       drain.
   * - Filter clear and the first request
     - No request is accepted during the clear. The first request finds an
       empty filter and reads memory.
   * - Two read responses on one port
     - Never interleaved. Their order is free unless they share an ID.
   * - Snoop responses from several clusters for one request
     - Collated in any order. Only the first data-carrying response is
       forwarded.

6 Progress
==========

6.1 Admission rules
-------------------

**Rule R3.** A request may not start (filter op, snoop or memory access), nor
count as started, before its same-ID predecessor has started. Without it, a
younger same-ID request can start, hold its line while it waits for the older
one's response, and have a filter victim placed behind it. With the normal
trackers full and the victim-only trackers held that way, the older request
finds no tracker for its victim and nothing frees.

**Rule R4.** While an older non-writeback request waits at ingress for a
tracker, younger writebacks (WriteBack, WriteClean, WriteEvict, Evict) are
admitted only while fewer than ``WRITEBACK_LIMIT`` writebacks hold trackers.
Writebacks may take trackers down to the victim-only reserve and other
requests only down to ``NUM_RESERVED``, so without this rule a steady
writeback stream would keep all other requests out.

**Rule R6.** An I/O port may have at most ``IO_LINE_LIMIT`` requests in the
queue of one line. A request counts from its admission until the admission
check sees it release the line, which is up to four cycles after the event
that Table 18 gives, so a request of its port to the line that is judged in
that time is held. A request over the limit is refused at admission and
waits in its port's address register. It keeps no place in the line order
while it waits. Once its own port's request on the line releases the line, it
is admitted at the tail of the line queue like a new arrival (section 5.2).
Without the limit, I/O requests could fill all normal trackers on one hot
line.

**Rule R7.** Each requester port holds at most one address request in its
address register at the ingress. AR and AW READY of a port are driven from
registers only. Both are high while the port holds no request, and both stay
low from a handshake until every request taken in it has been admitted or
passed to the barrier and DVM unit. The one exception is a cluster port in
phase one of a drain (section 10.3). After each cycle in which such a port
held nothing and took nothing, its AR, AW and W READY are low for one cycle,
and phase one can end only in such a cycle. A refused request is admitted like any
other and takes a tracker for its error response, so it releases the port too.
When an AR and an AW are handshaken in the same cycle, the AR enters the
address register and the AW waits in a second register (the hold register)
until the AR has left. For line order (section 5.2) and for barriers
(Table 25), the AW counts as handshaken in the cycle in which it enters the
address register, and its wait in the hold register is a term of the bounds
of section 6.2. A write holds one of the four W slots of its port from its
admission until its last W beat has been written into the line buffer. AW
READY is also low while all four slots are held, so an accepted write never
waits for room to route its W data. The rule keeps one request per port ahead
of any other request at the admission register, which bounds ``t_A``.

6.2 Line request bound
----------------------

Every bound of this section runs from the first cycle in which the requester
drives VALID for the request to the handshake of its response, which is the
last R beat or the B. A request *enters* its port's address register at its
handshake, or for the AW of a pair, in the cycle in which it leaves the hold
register. A request is *held* while rule R6 keeps it in the address register.

**Predecessors.** Requests to one line are served in admission order, and a
request admitted later joins the queue behind the request. The predecessors
of a request are therefore the requests in its line queue when it is
admitted. Each other cluster has at most one of them (requester rule 2) and
each other I/O port at most ``IO_LINE_LIMIT`` (rule R6). An I/O request that
is admitted has fewer than ``IO_LINE_LIMIT`` of its own port ahead of it, and
a cluster request has none. Either way a request has at most

``N = (NUM_CLUSTERS - 1) + NUM_IO_PORTS x IO_LINE_LIMIT``

predecessors, which is 6 at full size. A filter victim placed ahead of the
request adds one more.

A cluster request can also find the previous request of its own cluster to
the line still in the queue. That request has responded and has been
acknowledged, but rule R1 keeps the line until the memory port has taken a
posted write that the request owes, which takes at most ``t_Q`` more. An
I/O port meets no such wait, because rule R6 counts its request until the
line is released.

**Times.** ``S`` is the longest time from a request becoming head of its line
to the later of its line release and its response handshake. ``t_A`` is the
longest time from a request entering its address register to its admission,
when nothing holds it. ``W`` is the longest time from the first VALID of a
request to its entering the address register, when no request of its port at
the ingress is held.

**Derivation.** Take a request ``r`` and let ``m`` be the number of earlier
requests of its own port whose line release it waits for through rule R6,
either because ``r`` itself is held or because a held request is ahead of it
in its port's address or hold register. A cluster request has ``m = 0``.

1. Before the address register, ``r`` waits for the requests of its port
   already in the address and hold registers. Each that is not held leaves
   within ``t_A``, and a write also waits up to ``t_W`` for room for its W
   job. Hence ``W = 2 x t_A + t_W``.
2. A request that is not held waits at the ingress only for older requests
   and, when trackers run short, for a tracker (section 5.2). With free
   trackers it is admitted within ``t_A`` of entering the address register.
3. Once admitted, ``r`` has at most ``N`` predecessors and, for a cluster
   request, the remaining ``t_Q`` of its own previous request. Each
   predecessor holds the line at most ``S`` after it becomes head, and the
   next becomes head when it releases the line. ``r`` therefore becomes head
   within ``t_Q + N x S`` of its admission and responds within ``S`` of
   that.
4. A request that ``r`` waits for through rule R6 was admitted before the
   held request entered the address register, so by step 3 it releases the
   line within ``(N + 1) x S``, and the admission check sees the release up
   to four cycles later (rule R6). The held request is refused within
   ``t_A`` and is admitted within ``t_A`` of the cycle in which the check
   sees the release. Each of the ``m`` requests thus adds
   ``t_A + (N + 1) x S`` and those four cycles.

Counted from the cycle in which ``r`` enters its address register, a line
request therefore responds within

``T_E(m) = t_A + t_Q + m x (t_A + (N + 1) x S) + (N + 1) x S``

and its bound from the first VALID is

``T(m) = W + T_E(m)``

The term ``t_Q`` is counted for every request, although only a cluster
request can meet it. For an I/O request it covers the four cycles of step 4
for each of the ``m`` requests while ``4 x m`` does not exceed ``t_Q``, which
holds for every row of Table 28.

A cluster request and an I/O request that is not held and finds no held
request of its port ahead have ``m = 0``. For the ``k``-th of a run of
requests of one I/O port to one line, each sent before the admission check
has seen the one ahead release the line, ``m = k - 1``. The cost of such a
run falls on the port that sends it, and ``T(0)`` holds for every other
request.

**Line buffer banks.** The line buffer has one bank for each beat of a line,
and each bank takes one write and gives one read per cycle. Its writers are
the W data of each port, the CD data of each cluster and the R data of each
memory port, ``NUM_WRITERS = NUM_PORTS + NUM_CLUSTERS + 2``. Its readers are
the R stream of each port and the W data of each memory port,
``NUM_READERS = NUM_PORTS + 2``. Each side of a bank has one owner a cycle.
Ownership passes to the next client every cycle, and a client that owns bank
``b`` in one cycle owns bank ``b + 1`` in the next. A slot that its owner
leaves idle goes round-robin to the other clients. A beat therefore waits at
its bank at most:

- ``b_W = NUM_WRITERS`` cycles for a W or CD beat, counted from its first
  VALID, of which one cycle registers its request,
- ``NUM_WRITERS - 1`` cycles for a memory R beat, counted from its entry into
  the fill register that the line buffer keeps for its memory port, and
- ``b_R = NUM_READERS - 1`` cycles for a read by an R stream or by a memory
  write.

The bound counts ``b_W`` for a memory R beat too. A burst whose beats are
asked for one per cycle in increasing beat order waits at most once, for its
first beat, and keeps its slots after that. The bound uses this for the R
stream of a ready response, which runs one beat per cycle while R is ready,
for the data of a memory write, which is read one beat per cycle, and for
the W data of a write, which the hammer conditions offer one beat per cycle.
It counts a wait for every CD and memory R beat, because memory can
interleave the beats of two reads, a cluster can leave gaps between CD beats
and a CD burst wraps.

**Terms of S.** With ``K`` lines in use, ``K_M`` lines with memory traffic
(non-snooping ones included), ``L_S`` the snoop answer latency, ``L_M`` the
memory latency, ``O`` the outstanding requests of one port and ``L_A`` the
acknowledge delay,

``S = t_L + max(2 x t_S, L_M) + t_K + t_Q + t_M + t_C + t_O + L_A``

Table 27 gives the value of each term under the hammer conditions. The terms
are:

- ``t_L = 3 + 2 x (K - 1)``, the filter op behind the ops of other heads in
  the filter bank.
- ``t_S = (K - 1) + 2 + L_S``, one snoop round. A line job needs room only in
  the snoop queues of its own targets, and the snoop queues of the targets
  hold at most the jobs of the ``K - 1`` other heads. The term
  ``max(2 x t_S, L_M)`` covers two rounds under the one-holder rule, or the
  wait for the B of an earlier write of the line, which overlaps the snoops.
- ``t_K = BEATS_PER_LINE x b_W``, the line data of the request (CD beats or
  memory R beats) written into the line buffer, each beat waiting at its
  bank.
- ``t_Q = L_M + BEATS_PER_LINE + b_R + 1``, the wait for a free slot of the
  memory port when all four slots hold requests that wait for the B of an
  earlier write. That write is already issued, so its last W beat leaves
  within ``BEATS_PER_LINE + b_R + 1`` cycles, the last one in the W register
  of the memory port, and its B comes ``L_M`` after that.
- ``t_M = (BEATS_PER_LINE + b_R) x (K_M - 1) + 7 + b_R + L_M``, one memory
  access behind the accesses of the other lines in the port queue. A read
  ahead holds AR for one cycle, but a write ahead holds W for its four beats
  and the bank wait of its first beat, so each other line is counted as a
  write. The constant 7 includes the cycle of the W register.
- ``t_C = max(t_S, L_M) + t_K + BEATS_PER_LINE x b_R``, the hold. A response
  is *ready* once its whole line is in the line buffer and its snoops are
  collated. The responses of a port start on its R channel in the order in
  which they were queued. A response that is not ready starts only while it
  is the only response queued for the channel, so a ready response waits
  behind at most one such early start. The responses queued ahead of it that
  are not ready wait for their data at the same time. Each of them has its
  last snoop answered within ``t_S`` or its last memory beat within ``L_M``
  and its data written within ``t_K`` of that, and the beats of the early
  start are each read with their own bank wait.
- ``t_O = O x (BEATS_PER_LINE + b_R)``, the R beats of the ready responses of
  the port, each response waiting once for its first bank. A B takes one
  cycle of the B channel, which this term also covers.
- ``L_A``, the acknowledge of a cluster request, which holds the line
  (section 5.5).

A write needs its W beats before its memory write. They are written into its
line from its admission, behind the beats of at most three earlier writes of
its port, and the W data of each write waits once at its first bank. That
takes at most ``t_D = 4 x (BEATS_PER_LINE + b_W)`` cycles. The time of a
write up to its B, ``max(t_L + t_S, t_D) + t_Q + t_M + O + L_A``, is
therefore within ``S`` under the hammer conditions (Table 27).

**Terms of t_A and W.** A request that enters its address register is
admitted three cycles later, plus one cycle for each older request of another
port that takes the admission register first. Each other port holds one
request at the ingress (rule R7), and an I/O request may also be refused once
by rule R6 before it, so ``t_A = 3 + (NUM_PORTS - 1) + NUM_IO_PORTS``. The
same path takes barrier and DVM requests to sal_mbd.
``t_W = BEATS_PER_LINE + b_W`` is the wait for room for a W job, which is the
time to write the last four beats of the oldest write of the port. A
request that waits for a tracker, a victim placed ahead of it and a same-ID
predecessor that has not responded add their waits to ``t_A`` and ``S``.
None of them arises under the conditions of section 6.3.

6.3 Hammer test
---------------

The hammer test has all seven ports issue random requests of the transaction
set, other than barriers and DVM, to eight lines in filter mode. The I/O ports
also issue ReadNoSnoop and WriteNoSnoop to two further lines. Memory returns
the last R beat within 32 cycles of AR and the B within 32 cycles of the last
W beat. Clusters return the CR and all CD beats within 32 cycles of AC and
acknowledge within 4 cycles. R, B and AC are always ready, and W beats are
offered from the cycle of their AW. Each I/O port keeps at most 8 requests
outstanding, and the outstanding requests of a port all have distinct IDs.
At most 4 x 8 + 3 x 8 = 56 requests are then outstanding, which is
``NUM_TRACKERS - NUM_RESERVED``, so no request waits for a tracker. No request
has a same-ID predecessor, and the eight lines fall in different filter sets,
so no filter victim is made on them.

The bounds of section 6.4 are evaluated with the line traffic of the hammer
test, and with DVM traffic added for the DVM rows of Table 28 and where it
says so. Every cluster may then keep DVM messages and a Sync outstanding at
the rate that requester rule 9 allows, answers DVM snoops within 32 cycles
like other snoops, and sends each DVM Complete within 32 cycles (``L_D``) of
the CR of the ``SNP_DVM_SYNC`` that asks for it.

Table 27 gives the terms of the bounds under these conditions.

.. list-table:: Table 27. Bound terms under the hammer conditions
   :header-rows: 1
   :widths: 30 20 50

   * - Term
     - Value (cycles)
     - Basis
   * - ``N``
     - 6
     - 3 other clusters + 3 I/O ports x 1
   * - ``t_A``
     - 12
     - 3 + 6 other ports + 3 I/O refusals
   * - ``b_W``
     - 13
     - ``NUM_WRITERS = 13``
   * - ``b_R``
     - 8
     - ``NUM_READERS = 9``
   * - ``t_W``
     - 17
     - One write of four beats, ``BEATS_PER_LINE + b_W``
   * - ``W``
     - 41
     - ``2 x t_A + t_W``
   * - ``t_L``
     - 17
     - ``K = 8``
   * - ``t_S``
     - 41
     - ``L_S = 32``
   * - ``max(2 x t_S, L_M)``
     - 82
     - Two snoop rounds
   * - ``t_K``
     - 52
     - ``BEATS_PER_LINE x b_W``
   * - ``t_Q``
     - 45
     - ``L_M = 32``, four W beats, ``b_R`` and the W register
   * - ``t_M``
     - 155
     - ``K_M = 10``, ``L_M = 32``
   * - ``t_C``
     - 125
     - ``max(t_S, L_M) + t_K + BEATS_PER_LINE x b_R``
   * - ``t_O``
     - 96
     - ``O = 8``
   * - ``L_A``
     - 4
     -
   * - ``S``
     - 576
     - Sum of the eight terms above
   * - ``t_D``
     - 68
     - W beats of four writes, ``4 x (BEATS_PER_LINE + b_W)``
   * - Write to its B
     - 280
     - ``max(t_L + t_S, t_D) + t_Q + t_M + O + L_A``, within ``S``
   * - ``t_B``
     - 18
     - ``t_A`` + 6 other ports, each a second cycle
   * - ``W_B``
     - 53
     - ``2 x t_B + t_W``
   * - ``S_D``
     - 691
     - ``S`` with DVM traffic, ``S + 3 x (DVM_SLOTS + L_S) + 7``
   * - ``t_X``
     - 8
     - sal_mbd answer once its last condition is met
   * - ``t_R``
     - 262
     - ``t_O + t_C + 5`` with DVM traffic, ``t_C`` increased by
       ``DVM_SLOTS + L_S``
   * - ``t_V``
     - 72
     - One DVM snoop round, ``2 x L_S + 8``
   * - ``t_J``
     - 144
     - DVM jobs ahead in sal_mbd, ``2 x t_V``
   * - ``t_DVM``
     - 486
     - ``t_J + t_V + t_X + t_R``

Table 28 gives each bound under these conditions beside the 2,000-cycle
requirement, which the hammer tests measure from the first VALID. The
barrier and DVM rows are derived in section 6.4. Each row is the formula
evaluated with the values of Table 27.

.. list-table:: Table 28. Bounds under the hammer conditions
   :header-rows: 1
   :widths: 34 30 18 18

   * - Request
     - Formula
     - Bound (cycles)
     - Requirement (cycles)
   * - Cluster request
     - ``T(0)``
     - 4,130
     - 2,000
   * - I/O request, not held
     - ``T(0)``
     - 4,130
     - 2,000
   * - I/O request held behind one request of its port on the line, or
       behind a held request of its port (the second of a run)
     - ``T(1)``
     - 8,174
     - 2,000
   * - Third of a run of one I/O port on one line
     - ``T(2)``
     - 12,218
     - 2,000
   * - Eighth of a run of one I/O port on one line, the most that the
       hammer conditions allow
     - ``T(7)``
     - 32,438
     - 2,000
   * - Cluster request with DVM traffic
     - ``T(0)`` with ``S_D``
     - 4,935
     - 2,000
   * - Memory barrier of a cluster
     - ``T_MB(0)``
     - 4,150, and 4,955 with DVM traffic
     - 2,000
   * - Synchronization barrier of a cluster
     - ``T_SB(0)``
     - 4,350, and 5,155 with DVM traffic
     - 2,000
   * - Memory barrier of an I/O port behind a held request of its port
     - ``T_MB(1)``
     - 8,194
     - 2,000
   * - Memory barrier of an I/O port behind the seventh of a run on one
       line, the most that the hammer conditions allow
     - ``T_MB(6)``
     - 28,414
     - 2,000
   * - Synchronization barrier of an I/O port behind a held request of its
       port, and behind the seventh of a run
     - ``T_SB(1)``, ``T_SB(6)``
     - 8,394 and 28,614
     - 2,000
   * - DVM message, no DVM request of its cluster ahead
     - ``T_DM`` with ``D = 0``
     - 540
     - 2,000
   * - DVM Sync to its R beat, no DVM request of its cluster ahead
     - ``3 x t_B + t_DVM``
     - 540
     - 2,000
   * - DVM Sync to the CR of its ``SNP_DVM_COMPLETE``, no DVM message of
       its cluster or of the last target ahead
     - ``T_SC`` with ``D = D_T = 0``
     - 572
     - 2,000
   * - DVM Complete behind two DVM Completes of its cluster
     - ``T_DC`` with ``D = 0``
     - 324
     - 2,000

Each DVM message of the cluster ahead adds ``t_DVM`` (486 cycles) to the
DVM rows.

The hammer test measures the maximum over all requests from the first VALID
and checks it against 2,000 cycles. It also reports the maximum from the
handshake.

**Known limit.** Every line request and barrier row of Table 28 is above the
2,000-cycle requirement. The bound is 4,130 cycles for a cluster request and
for an I/O request that is not held, 4,935 cycles for a cluster request under
DVM traffic, and 32,438 cycles for the eighth of a run of requests of one I/O
port to one line. These figures are a known limit of the bound of this
specification, which takes the worst case of every term for every
predecessor at once. They are not measured figures, and the requirement is
checked on the maximum that the hammer tests measure (Table 32). The DVM rows
are within 2,000 cycles.

6.4 Barrier and DVM bounds
--------------------------

Barriers and DVM requests leave the address register through the barrier and
DVM register of the ingress into a request register that sal_mbd keeps for
each port. The barrier and DVM register is shared by all ports and takes a
request at most every other cycle, so a request waits there behind at most
one request of every other port and reaches sal_mbd within
``t_B = t_A + (NUM_PORTS - 1)`` of entering its address register. When no
request of its port at the ingress is held, it enters the address register
within ``W_B = 2 x t_B + t_W`` of its first VALID. Rule R6 never holds a
cluster request. A barrier of an I/O port can wait behind a held request of
its own port (rule R7), and the barrier bounds below take ``m`` for it as in
section 6.2.

sal_mbd keeps the barriers, DVM message, Sync and DVM Complete of each port
apart, and a request is answered after earlier barrier and DVM requests of
its own port only. Three resources are shared by all ports, and their waits
are terms of the bounds below: the barrier and DVM register of the ingress
(``t_B``), the DVM job slots of the snoop engine (``t_J``) and the error
register of sal_mbd. The error register holds the response of a refused
barrier or Sync. A refused request waits for it behind at most one refusal of
every other port, each of which holds it until its response is taken within
``t_X + t_R``, so the wait is at most ``(NUM_PORTS - 1) x (t_X + t_R)``. No
request is refused under the conditions of section 6.3.

**Barriers.** Each half of a memory barrier is answered within ``t_X`` once
every request that its port handshook before it has sent its response. A
line request responds within ``T_E(m)`` of entering its address register
(section 6.2), and a barrier that waits behind a held request of its port
reaches sal_mbd before that request responds. The barrier therefore takes at
most

``T_MB(m) = W_B + T_E(m) + t_X``

where ``m`` is the largest ``m`` of the earlier requests of its port. A
cluster barrier has ``m = 0``. Where an earlier DVM request of the port has
a longer bound (below) than ``T_E(m)``, that bound takes the place of
``T_E(m)``. This does not arise for the rows of Table 28. A
synchronization barrier also waits for the memory B of each posted write
owed by those earlier requests. Such a write is taken by the memory port
before its request releases the line (rule R1) and has its B within
``t_Q + t_M`` of that, so

``T_SB(m) = T_MB(m) + t_Q + t_M``

The posted writes of other ports and of filter victims that it may also wait
for (Table 25) are outstanding when it reaches sal_mbd, so each is taken
within ``S`` and has its B within ``t_Q + t_M`` of that, which ``T_SB`` also
covers.

**DVM jobs.** sal_mbd forwards a message or Sync as one DVM job. Each cluster
has three sources of DVM jobs (its message, its Sync and the
``SNP_DVM_COMPLETE`` of its Sync), and a job waits in sal_mbd behind at most
one job of every other source. The snoop engine holds ``DVM_SLOTS`` (4) DVM
jobs at a time for all ports, so a job is taken within ``t_J = (ceil(3 x
NUM_CLUSTERS / DVM_SLOTS) - 1) x t_V``. A DVM job that has waited one cycle in
the snoop engine withholds the queue room of its targets from new line jobs,
so at most one more line job joins those queues ahead of it. Its wait for room
is then at most one answer from each target, and its snoops are answered
within ``t_V = 2 x L_S + 8``. The R beat is then offered within ``t_X`` and
waits for the R channel of its port at most ``t_R = t_O + t_C + 5``. The terms
are the beats of the other line responses of the port, one hold (section 6.2)
and the other R beats that sal_mbd can owe the port at the same time. A DVM
Complete beat can find a barrier half, a message beat, a Sync beat and the
beats of two earlier DVM Completes ahead of it. A message or Sync beat finds at
most the beat of the other of the two and three DVM Complete beats, because a
barrier half waits for the DVM beats that were owed when it arrived and
requester rule 8 keeps a cluster from sending a message or Sync while its
barrier is outstanding. One DVM job thus takes
``t_DVM = t_J + t_V + t_X + t_R`` from its arrival in sal_mbd to the R
handshake of its beat.

**DVM requests of one cluster.** The sal_mbd request register of a port holds
one request, and a request leaves it only when sal_mbd takes it. A Sync is
taken at once or refused (section 4.8). A DVM Complete is taken at once
while fewer than ``NUM_CLUSTERS`` R beats of DVM Completes of its cluster are
owed. A cluster that follows the requester rules owes at most one DVM
Complete for the Sync of each other cluster, so its DVM Completes are always
taken at once. A DVM Complete with no Sync waiting for it is also owed an R
beat (SLVERR, section 8), so a cluster that sends such requests and holds
RREADY low can reach the limit. The next DVM Complete then waits in the
sal_mbd request register of its port until the R handshake of the oldest owed
beat, and the AR READY of the port stays low behind it. It is neither refused
nor dropped, and the other ports are not held. The R beats of the DVM Completes
of a cluster leave in arrival order. A DVM message is taken only after the R
handshake of the previous message of its cluster. A DVM request therefore
first waits for the DVM messages of its cluster that are outstanding at its
first VALID, which takes at most

``D = j x t_DVM``

where ``j`` is the number of those messages. The bounds are:

- a DVM message, ``T_DM = 3 x t_B + D + t_DVM``,
- a Sync to its R beat, ``3 x t_B + D + t_DVM``,
- a DVM Complete, ``T_DC = 3 x t_B + D + t_X + t_R``,
- a Sync to the CR of its ``SNP_DVM_COMPLETE`` snoop,
  ``T_SC = 2 x (3 x t_B + t_J + t_V) + L_D + D + D_T``.

For ``T_SC``, the snoops of the Sync are answered within
``3 x t_B + D + t_J + t_V`` of its first VALID, and each target sends DVM
Complete within ``L_D`` of its answer. The DVM Complete of the last target
is taken within ``3 x t_B + D_T`` of its first VALID, where ``D_T`` is ``D``
of that DVM Complete, and the ``SNP_DVM_COMPLETE`` job then has its CR within
``t_J + t_V``. A cluster may send DVM Complete while its own barrier is
outstanding (requester rule 8), so a Sync of another cluster never waits for
that barrier.

**Line requests with DVM traffic.** DVM snoops share the snoop queues and the
in-flight limit with line snoops. Each snoop round of a line request can wait
for up to ``DVM_SLOTS`` DVM snoops in the AC queue and for one answer to free
an in-flight slot, which adds ``DVM_SLOTS + L_S`` to ``t_S`` and to ``t_C``.
The R beats that sal_mbd owes a cluster, at most one each for a barrier
half, a message, a Sync and an error response and three for DVM Completes,
add up to 7 cycles to its ``t_O`` term. ``S`` then becomes
``S_D = S + 3 x (DVM_SLOTS + L_S) + 7``, and every line request bound takes
``S_D`` in place of ``S``. A line request that finds a barrier or DVM request
of its own port ahead of it at the ingress waits ``t_B`` instead of ``t_A``
for it, plus the ``D`` of that request. Table 28 gives the bound of a cluster
request with no DVM request of its own ahead.

7 Race rules
============

**Race rule 1 (writeback meets a snoop).** A cluster that has issued a
WriteBack, WriteClean, WriteEvict or Evict keeps the line until that request's
B and answers snoops to it as if the request had not been issued. When the
block serves the request it checks the requester's presence bit. A clear bit
means an earlier invalidating snoop already took the line, or that the bit was
cleared without a snoop after the requester left the domain, for example by
the reuse of its entry (section 4.9). Either way the request is stale: its W
data is dropped, memory is not written and the B is OKAY. A set bit means the
data is current, because another cluster can write the line only after
invalidating this one. WriteEvict data is never written to memory,
because a UniqueClean line is already current there.

**Race rule 2 (CleanUnique that lost its copy).** A clear presence bit at the
lookup of a CleanUnique means an invalidating snoop removed the requester's
copy while the request waited. The block then performs it as a ReadUnique.
It snoops the other holders with ``SNP_READ_UNIQUE`` and returns the whole
line (four R beats, beats 0 to 3) with IsShared 0 and PassDirty set when
dirty data was passed. A CleanUnique whose requester is still marked
completes with one dataless beat after the other holders are invalidated and
any dirty data from them has been taken by the memory port. A set bit always
means the copy is still there, because of requester rule 4.

8 Errors
========

Each accepted request gets exactly one response, error or not. A request
that fails a check below is refused. It gets SLVERR with no other effect, in
its same-ID order, and its beats are never interleaved with another response
on the port. Table 29 gives the action for each error and the kind it logs.
When a request fails more than one check, the first listed is logged.

A refused read gets ARLEN + 1 R beats (up to 256), each with SLVERR, IsShared
and PassDirty 0 and undefined data, and RLAST on the last beat only. A
refused write gets one B with SLVERR, which is sent only after the handshake
of its last W beat. Its W beats (len + 1, or none for Evict) are taken and
dropped. They change no line and are never taken as the data of a later
write.

A refused request leaves the block as it was. The filter is not updated, no
snoop or memory access is made, and the requester keeps its line in the state
it had when it issued the request. A cluster whose WriteBack, WriteClean,
WriteEvict, Evict or CleanUnique is refused therefore still holds the line,
still dirty where it was dirty, is still marked in the filter, and answers
later snoops to the line from that state. It may issue the request again.

.. list-table:: Table 29. Errors
   :header-rows: 1
   :widths: 42 34 24

   * - Case
     - Action
     - Logged kind
   * - Unknown opcode, or an opcode on the wrong channel
     - SLVERR, no state change
     - ``ERR_UNKNOWN_OPCODE`` (1)
   * - Opcode not allowed on the port (Table 9)
     - SLVERR, no state change
     - ``ERR_OPCODE_PORT`` (2)
   * - Domain not allowed for the opcode (Table 11)
     - SLVERR, no state change
     - ``ERR_DOMAIN`` (3)
   * - Burst not INCR
     - SLVERR, no state change
     - ``ERR_BURST`` (4)
   * - Size not 16 bytes
     - SLVERR, no state change
     - ``ERR_SIZE`` (5)
   * - Burst crossing a line
     - SLVERR, no state change
     - ``ERR_LINE_CROSS`` (6)
   * - New coherent, maintenance or DVM message or Sync request from a
       cluster whose enable is clear (section 10.3, step 2)
     - SLVERR, no state change
     - ``ERR_CLUSTER_DISABLED`` (8)
   * - Barrier half while an earlier half of its port on the same channel
       has not had its R or B handshake, judged when the half reaches
       sal_mbd, between 3 and ``t_B`` cycles after its handshake
       (section 6.4), or second DVM Sync (section 4.8)
     - SLVERR, no state change
     - ``ERR_SECOND_OUTSTANDING`` (7)
   * - Memory read error
     - SLVERR on R when the error is on a beat that the request returns,
       and possibly when it is on another beat of the line read. Logged
       once. Filter update kept.
     - ``ERR_MEM_READ`` (9)
   * - Memory write error on a requester write or a cleaning request
     - SLVERR on B or R
     - ``ERR_MEM_WRITE`` (10)
   * - Memory write error on a posted write
     - Logged only
     - ``ERR_POSTED_WRITE`` (11)
   * - Snoop response with Error set
     - SLVERR to the requester. Only logged for a filter victim.
     - ``ERR_SNOOP_RESPONSE`` (12)
   * - CR with no snoop outstanding
     - Dropped
     - ``ERR_UNEXPECTED_CR`` (13)
   * - CD with no data expected
     - Dropped
     - ``ERR_UNEXPECTED_CD`` (14)
   * - RACK or WACK with no response to acknowledge, or DVM Complete with no
       Sync waiting
     - Acknowledge dropped. The DVM Complete gets SLVERR on R.
     - ``ERR_UNEXPECTED_ACK`` (15)

An error passed on R is carried on at least the last beat, and earlier beats
may carry it too. The writebacks, non-snooping requests, barriers and DVM
Complete of a cluster whose enable is clear are served normally.

A snoop response with Error set makes the response of its request SLVERR,
whether or not the erring response carried data. The request otherwise
completes as it would without the error. Its filter update is kept, and its
data comes from another holder or from memory. The data of an erring response
is never forwarded. Among responses of one request that arrive in one cycle,
a response without Error is taken before an erring one. Erring dirty data
(PassDirty set) still hands over the duty to write the line back. If a
response without Error passed the line in an earlier cycle or the same one,
the erring data is dropped and that line is written back instead. Otherwise
the erring data is written to memory, under the W bytes of a WriteUnique,
before the line is read from memory, and data from a later response of the
request is dropped, so a data read returns the written line with PassDirty 0.
A data read (ReadOnce,
ReadClean, ReadNotSharedDirty, ReadShared, ReadUnique, and a CleanUnique
performed as ReadUnique) carries the error on at least its last R beat.
CleanUnique, MakeUnique, CleanShared, CleanInvalid and MakeInvalid carry it
on their dataless R beat, and WriteUnique and WriteLineUnique on their B. A
filter victim has no requester, so its error is only logged.

The error log keeps the first error after it was last cleared. It records the
kind, the port, the opcode and the address of the request concerned and sets
the valid bit. Memory read and write errors record the line address of the
access and leave port and opcode undefined. A posted-write error records the
line address of the write, with the offset bits zero, and the number of the
memory port (0 or 1) in the port field. Its opcode is undefined. A snoop
response error records the line address of the request (address bits 5:0
zero), its opcode, and as the port the cluster that answered with Error. A
filter victim records CleanInvalid (0x09) as its opcode. A request whose
snoops return Error more than once makes one entry, for the first such
response, or for the lowest cluster when several arrive in one cycle, and
every one of those responses is counted. An Error
on a DVM snoop, and CR, CD and acknowledge errors, record the cluster as the
port and leave the rest undefined. A further error
while the log is valid sets the overflow bit and is only counted. When
several errors occur in one cycle, one of them is logged and the overflow bit
is set. The count
goes up by one for each error, including several in one cycle, and saturates.
An error also sets the interrupt status bit. Section 10 gives the registers.

9 Reset
=======

The block has one clock domain and one reset. ``i_rst_n`` is synchronous and
active low, and the block is in reset at each clock edge that samples it low.
Reset returns all control registers, trackers, queues and FIFOs to idle and
the registers of Table 30 to their reset values. Outstanding transactions are
lost, so requesters and memory must be reset with the block. No RAM content is
relied on.

After reset the block clears the filter, writing one row per bank per cycle
for ``SF_SETS / 2`` cycles (1,024 at full size, 128 at layout size). While
reset is asserted and until the clear ends:

* the READY signals of the requester ports (AR, AW, W, CR, CD) are low, and
  RACK and WACK are ignored,
* no VALID is asserted on R, B, AC or any memory port channel,
* ``o_apb_pready`` and the memory R and B READY are low while reset is
  asserted, and the APB port works during the clear.

The requester READY signals rise no more than ``SF_SETS / 2 + 4`` cycles after
the first edge that samples ``i_rst_n`` high. A request that is valid in the
first cycle after the clear is accepted at that cycle's edge. A reset in
mid-traffic behaves the same way.

10 Registers
============

10.1 Register map
-----------------

The APB slave has no wait states. PRDATA and PSLVERR are registered at the
edge that ends the setup phase, so a read returns the register value of the
setup cycle. An access to an offset not in Table 30, or a write to a read-only
register, gets PSLVERR with PRDATA 0, and the write has no effect. Reserved
bits read 0 and ignore writes. Table 30 gives the map.

.. list-table:: Table 30. Register map
   :header-rows: 1
   :widths: 12 22 12 54

   * - Offset
     - Register
     - Access
     - Contents
   * - 0x000
     - ID
     - RO
     - Block code and release
   * - 0x004
     - CONFIG
     - RO
     - Configuration parameters
   * - 0x008
     - MODE
     - RW
     - Filter or broadcast mode
   * - 0x00C
     - CLUSTER_EN
     - RW
     - Coherence enable per cluster
   * - 0x010
     - DRAINED
     - RO
     - Drained status per cluster
   * - 0x020
     - ERROR_INFO
     - RW1C
     - First error and log status
   * - 0x024
     - ERROR_ADDR_LO
     - RO
     - Address bits 31:0 of the first error
   * - 0x028
     - ERROR_ADDR_HI
     - RO
     - Address bits 39:32 of the first error
   * - 0x02C
     - ERROR_COUNT
     - RO
     - Errors since the log was cleared
   * - 0x030
     - IRQ_ENABLE
     - RW
     - Interrupt enable
   * - 0x034
     - IRQ_STATUS
     - RW1C
     - Interrupt status

10.2 Fields
-----------

Table 31 gives the register fields.

.. list-table:: Table 31. Register fields
   :header-rows: 1
   :widths: 18 12 18 16 36

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - ID
     - 7:0
     - minor
     - 0
     - Minor release number
   * - ID
     - 15:8
     - major
     - 1
     - Major release number
   * - ID
     - 31:16
     - block
     - 0x5341
     - Block code (ASCII "SA")
   * - CONFIG
     - 3:0
     - clusters
     - ``NUM_CLUSTERS``
     - Cluster ports
   * - CONFIG
     - 7:4
     - io_ports
     - ``NUM_IO_PORTS``
     - I/O ports
   * - CONFIG
     - 15:8
     - trackers
     - ``NUM_TRACKERS``
     - Trackers
   * - CONFIG
     - 20:16
     - sets_log2
     - log2(``SF_SETS``)
     - Filter sets as a power of two
   * - CONFIG
     - 28:24
     - ways
     - ``SF_WAYS``
     - Filter ways
   * - MODE
     - 0
     - broadcast
     - 0
     - 1 selects broadcast mode, 0 filter mode
   * - CLUSTER_EN
     - ``NUM_CLUSTERS``-1:0
     - enable
     - all ones
     - Coherence enable, bit c for cluster Cc
   * - DRAINED
     - ``NUM_CLUSTERS``-1:0
     - drained
     - 0
     - Bit c is 1 when cluster Cc has drained (section 10.3)
   * - ERROR_INFO
     - 0
     - valid
     - 0
     - An error is logged. Writing 1 clears the whole log, count included.
   * - ERROR_INFO
     - 1
     - overflow
     - 0
     - A further error came while valid was set
   * - ERROR_INFO
     - 7:4
     - kind
     - 0
     - Error kind (Table 29)
   * - ERROR_INFO
     - 10:8
     - port
     - 0
     - Port number (section 2), or the memory port for ``ERR_POSTED_WRITE``
   * - ERROR_INFO
     - 20:16
     - opcode
     - 0
     - Request opcode (Table 9)
   * - ERROR_ADDR_LO
     - 31:0
     - addr_lo
     - 0
     - Address bits 31:0
   * - ERROR_ADDR_HI
     - 7:0
     - addr_hi
     - 0
     - Address bits 39:32
   * - ERROR_COUNT
     - 31:0
     - count
     - 0
     - Errors since the log was cleared, saturating
   * - IRQ_ENABLE
     - 0
     - error
     - 0
     - Error interrupt enable
   * - IRQ_STATUS
     - 0
     - error
     - 0
     - An error was logged. Write 1 to clear.

``ID`` reads 0x5341_0100 in release 1.0. ``CONFIG`` reads 0x100B_4034 at full
size and 0x1008_1034 at layout size. An error in the same cycle as a clear of
the log is logged as the first error after the clear. ``o_interrupt`` is the
AND of IRQ_STATUS bit 0 and IRQ_ENABLE bit 0, registered, so it follows them
one cycle later. A write to MODE or CLUSTER_EN takes effect in the cycle after
its access phase.

10.3 Modes and drain
--------------------

In filter mode (the reset value) a request snoops the holders. In broadcast
mode a coherent request snoops the others and reads memory only after all
its snoop responses are in. The filter is read and updated the same way in
both modes, so the mode can be changed at any time.

A cluster is *in the domain* while its enable is set and during phase one of a
drain. Clearing a cluster's enable starts the drain:

1. Software cleans and invalidates the cluster's cache. This must be
   complete, with the B of every writeback received, before step 2.
2. Software clears the cluster's bit in CLUSTER_EN. Phase one starts. A
   coherent, maintenance, DVM message or DVM Sync request of the cluster gets
   SLVERR if the enable is clear in the cycle in which the request is chosen
   from its address register for admission, which is at the earliest the
   cycle after its handshake. Its writebacks, non-snooping requests,
   barriers and DVM Complete are still served, but a writeback that arrives
   after the cluster has left the domain may be dropped as stale (race
   rule 1). The cluster is still snooped and still receives DVM snoops.
3. Phase one ends when the cluster's input buffers are empty, no tracker holds
   its request, no Sync waits for its DVM Complete, and (rule R5) no barrier,
   DVM message or Sync that it issued is outstanding, up to its CR to the DVM
   Complete sent for its Sync. The cluster then leaves the domain. It gets
   no new snoops or DVM snoops, and its presence bits count as clear for
   targets, granted states and victim choice. A line snoop to it that was
   decided before it left but not yet issued is dropped, and the request goes
   on as if the cluster had answered without data.
4. DRAINED reads 1 once the cluster is out of the domain, no snoop or DVM
   snoop to it is queued or in flight, and no Sync waits for its DVM Complete.
   The cluster may then be powered down.

CR, CD, acknowledges and DVM Complete from a draining or disabled cluster are
always accepted. Setting the enable again ends the drain at once, and DRAINED
returns to 0. Presence bits left in the filter are harmless, because a
snooped cluster that holds nothing answers without data.

11 Performance targets
======================

Latency is counted in clock edges. Edge 0 is the edge at which the request
handshake completes at the requester port, and the latency is the number of
the first edge at which the output VALID is sampled high. The latency figures
are taken with the block otherwise idle, in filter mode, with memory and
snoops answering within 32 cycles. A miss is a ReadShared to a line that no
cluster holds. A hit is a ReadShared to a line that another cluster holds
unique. The forwarding figure starts at the CD handshake of the first beat of
the forwarded response. It is taken for that hit and for ReadOnce requests
starting at each of the four beats.

Bandwidth is the number of R beats taken on both memory ports divided by twice
the cycles of a window of at least 10,000 cycles, started after the first R
beat. All ports stream whole-line reads to distinct lines spread over both
memory ports, once with cold caches, once with warm caches and once with a
single read ID per port. With warm caches each cluster fill is preceded by an
Evict of one of that cluster's clean lines, and the filter has room for the
fill. Memory answers within 32 cycles, and R is always ready. The same test
run with 120-cycle memory and in broadcast mode is reported beside the target,
with no target for itself.

Table 32 gives the targets, and the README gives the figures measured.

.. list-table:: Table 32. Targets
   :header-rows: 1
   :widths: 34 16 20 14 16

   * - Figure
     - Target
     - Test
     - Measured by
     - Condition
   * - Filter miss, request to ARVALID
     - 6 edges at most
     - ``latency``
     - ``make test``
     - Filter mode
   * - Filter hit, request to ACVALID
     - 5 edges at most
     - ``latency``
     - ``make test``
     - Filter mode
   * - First CD beat to RVALID
     - 3 edges at most
     - ``latency``
     - ``make test``
     - All four AC beats
   * - Read bandwidth of both memory ports
     - 90% at least
     - ``bandwidth``
     - ``make test``
     - 32-cycle memory
   * - Request completion in the hammer test
     - 2,000 cycles at most
     - ``hammer``
     - ``make test``
     - Section 6.3
