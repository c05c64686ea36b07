Interface Specification
=======================

Calamansi-FCE takes the first 128 bytes of each received frame and returns one result per frame: an action index, an RSS queue and an exception code. The engine parses the header into a 328-bit flow key, looks the key up in a 2,048-entry flow cache, and on a miss searches a 4,096-rule ternary rule store. The RSS queue comes from a Toeplitz hash of fields chosen per port. Software configures the engine and updates rules through APB4 while traffic runs.

Everything below is visible at the ports and registers, and the reference model is written from it. Where two requests can meet on one resource, the outcome is given, or the order is stated to be free.

Clock, Reset and Ports
----------------------

There is one clock, ``clk`` at 384 MHz, and one asynchronous active-low reset, ``rst_n``. APB runs on ``clk``.

.. list-table::
   :header-rows: 1
   :widths: 26 10 12 52

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``hdr_valid``
     - in
     - 1
     - a header is offered
   * - ``hdr_ready``
     - out
     - 1
     - the engine accepts a header in this cycle
   * - ``hdr_data``
     - in
     - 1024
     - first 128 bytes of the frame, byte i in bits [8i+7:8i]
   * - ``hdr_handle``
     - in
     - 12
     - packet handle, returned with the result
   * - ``hdr_frame_len``
     - in
     - 14
     - frame length in bytes, FCS excluded
   * - ``hdr_port``
     - in
     - 2
     - ingress port, selects the port configuration
   * - ``hdr_mac_error``
     - in
     - 1
     - the MAC reported an error for this frame
   * - ``res_valid``
     - out
     - 1
     - a result is offered
   * - ``res_ready``
     - in
     - 1
     - the sink takes the result in this cycle
   * - ``res_handle``
     - out
     - 12
     - handle of the header the result belongs to
   * - ``res_action``
     - out
     - 16
     - action index
   * - ``res_rss_queue``
     - out
     - 7
     - RSS queue
   * - ``res_exception``
     - out
     - 4
     - exception code, zero when none
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - byte address
   * - ``pwdata``, ``prdata``
     - in, out
     - 32
     - write and read data
   * - ``pstrb``
     - in
     - 4
     - write strobes, only 4'b1111 is accepted
   * - ``pprot``
     - in
     - 3
     - ignored
   * - ``pready``, ``pslverr``
     - out
     - 1
     - access completes, access refused

Transfers
---------

A header is accepted in the cycle in which ``hdr_valid`` and ``hdr_ready`` are both high, and a result is transferred in the cycle in which ``res_valid`` and ``res_ready`` are both high. Once ``hdr_valid`` is high the sender must hold it and every ``hdr_*`` field stable until acceptance. Once ``res_valid`` is high the engine holds it and every ``res_*`` field stable until the transfer. Neither ``hdr_ready`` nor ``res_valid`` depends on the other side's signal in the same cycle.

``hdr_ready`` is high when the init sweep has finished, ``CTRL.enable`` is set, and the pipeline is not held. All three come from flops, so ``hdr_ready`` never depends on ``hdr_valid``. Only accepted headers in flight hold the pipeline, so with none in flight ``hdr_ready`` is high whenever the init sweep has finished and ``CTRL.enable`` is set.

A handle must not be offered again before its result has been transferred.

Every accepted header produces exactly one result. With all-hit traffic and ``res_ready`` held high, the engine accepts a header in every cycle, and a hit shows ``res_valid`` at most 12 cycles after its acceptance cycle (latency is the cycle of ``res_valid`` minus the cycle of acceptance).

We number the cycles after acceptance as follows. Stage Sk is the register written at the end of cycle k after the acceptance cycle, and S0 is the input register written by the accepting edge. The parser output is the S7 register. In cycle 8 the cache and fragment set indexes are hashed from S7 and presented to the RAMs, S9 captures the way RAM data, S10 is the decision stage D, and in cycle 11 the action RAM data and the D result enter the result port register.

Every per-header configuration value is sampled at acceptance: the port's key profile and RSS field set, ``VXLAN_PORT``, the active RSS copy and the rule epoch. A register write that completes in the same cycle as an acceptance does not apply to that header. It applies to headers accepted in later cycles, so no header ever sees a mix of two configurations.

Header Parsing
--------------

The parser reads the 128-byte window ``hdr_data`` and the frame length. Multi-byte fields are in network byte order, so the first byte on the wire is the most significant. A byte at index ``hdr_frame_len`` or above does not exist, even when it lies inside the window. A byte at index 128 or above may exist but cannot be read.

The parser walks the header chain from the Ethernet header inwards. At each step it reads only the header bytes listed below. The walk stops at the first header that is cut by ``hdr_frame_len`` or by the window, at an IP header with a bad version or IHL, at an unsupported header, or when nothing more is needed.

Ethernet
~~~~~~~~

The EtherType is at bytes 12 and 13. Values 0x8100 and 0x88A8 are VLAN tags in any order and combination, 4 bytes each, and the next EtherType follows the tag. At most two tags are accepted. A third tag TPID raises ``UNSUPPORTED`` without reading further. The parser reads bytes 0 to 13 plus 4 bytes per tag, so the L2 length is 14, 18 or 22 bytes.

An EtherType of 0x0800 starts IPv4 and 0x86DD starts IPv6 at the end of the L2 header. Any other value makes the frame non-IP. A non-IP frame is not an exception, and nothing after its EtherType is read.

IPv4
~~~~

The header starts at offset ``o``. Its length is IHL * 4 bytes when IHL is at least 5, and 20 bytes otherwise, and every byte of it is read. Options are skipped by IHL and not decoded. The header checksum is not checked.

* Version other than 4, or IHL below 5, raises ``BAD_IP`` and stops the walk.
* Total length below IHL * 4 raises ``BAD_IP``.
* ``o`` + total length greater than ``hdr_frame_len`` raises ``BAD_IP``. Ethernet padding makes the frame longer than the datagram, which is allowed.

The two total length conditions do not stop the walk. The upper-layer protocol is the protocol field, and the L4 header starts at ``o`` + IHL * 4.

IPv6
~~~~

The fixed header is 40 bytes at offset ``o`` and is read whole.

* Version other than 6 raises ``BAD_IP`` and stops the walk.
* ``o`` + 40 + payload length greater than ``hdr_frame_len`` raises ``BAD_IP`` without stopping the walk.

The parser follows the next header chain through these extension headers:

.. list-table::
   :header-rows: 1
   :widths: 35 15 50

   * - Header
     - Value
     - Length
   * - Hop-by-Hop Options
     - 0
     - (Hdr Ext Len + 1) * 8 bytes
   * - Routing
     - 43
     - (Hdr Ext Len + 1) * 8 bytes
   * - Destination Options
     - 60
     - (Hdr Ext Len + 1) * 8 bytes
   * - Fragment
     - 44
     - 8 bytes

Each extension header in the chain is read whole. At most four Hop-by-Hop, Routing and Destination Options headers in total are followed, plus at most one Fragment header. When the chain reaches a fifth header of the first kind, or a second Fragment header, the walk stops with ``UNSUPPORTED`` and that header is not read. Any other next header value is the upper-layer protocol. A non-first fragment ends the chain at its Fragment header, and its upper-layer protocol is that header's next header field.

Transport
~~~~~~~~~

The L4 header is read only when the IP header is not a non-first fragment.

* TCP (6) and UDP (17): bytes 0 to 3, the source and destination ports.
* GRE (47) at the outer level: bytes 0 to 3, to recognize NVGRE.
* Any other protocol: nothing is read, and the ports are zero.

Tunnels
~~~~~~~

Tunnels are recognized at the outer level only, and never in a non-first outer fragment.

* VxLAN is an outer UDP header whose destination port equals ``VXLAN_PORT``. The VxLAN flags are not checked.
* NVGRE is an outer GRE header with C = 0 (bit 7 of byte 0), K = 1 (bit 5 of byte 0), S = 0 (bit 4 of byte 0), version 0 (bits 2 to 0 of byte 1) and protocol type 0x6558. Other flag bits are ignored. Any other GRE header is a plain protocol 47 packet without ports and without tunnel.

We say that a port uses the inner headers when its key profile is ``PROFILE_INNER`` or its RSS field set has the inner bit. For such a port the parser continues into a recognized tunnel:

* VxLAN: bytes 0 to 15 after the UDP header start are read (the UDP header and the 8-byte VxLAN header). The VNI is VxLAN header bytes 4 to 6. The inner Ethernet header starts 16 bytes after the UDP header start.
* NVGRE: the 8-byte GRE header is read. The VSID is GRE bytes 4 to 6, and byte 7 (the flow ID) is ignored. The inner Ethernet header starts 8 bytes after the GRE header start.

The inner Ethernet, IP and L4 headers follow the same rules as the outer ones, with the same limits and exceptions, except that inner GRE and inner UDP are never tunnels. For a port that does not use the inner headers, nothing after the bytes needed to recognize the tunnel is read, so the inner headers can raise no exception.

Fragments
~~~~~~~~~

An IPv4 header is a fragment when MF is set or the fragment offset is nonzero. An IPv6 header is a fragment when the chain holds a Fragment header, whatever its offset and M flag. A fragment is first when its offset is zero, and non-first otherwise. A non-first fragment has no L4 parse, so its ports are zero and no exception can come from its L4 header.

A fragment is marked only when its series key can be read, that is when the 20 fixed bytes of an IPv4 header, or the IPv6 fixed header and the whole Fragment header, lie below ``hdr_frame_len`` and below index 128. Cut IPv4 options or later headers do not prevent it, and neither does a bad version or IHL of an IPv4 header.

The parser marks a fragment of the outer IP header for every profile. When the outer IP header is not a fragment, the port's key profile is ``PROFILE_INNER``, and the inner IP header of a tunnel is a fragment, the parser marks the inner fragment instead. For every marked fragment it records:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Value
   * - offset
     - fragment offset in 8-byte units
   * - more fragments
     - IPv4 MF, IPv6 M
   * - payload length
     - IPv4 total length minus IHL * 4, IPv6 payload length minus the bytes from the end of the fixed header to the end of the Fragment header
   * - scope
     - VNI or VSID for an inner fragment, zero for an outer one
   * - series key
     - 38 bytes, see below

The series key is, in this byte order: source address (16 bytes), destination address (16 bytes), ID (4 bytes), protocol (1 byte) and IP version (1 byte, 4 or 6). IPv4 addresses sit in the last 4 bytes of their 16-byte fields with zeros before them. The IPv4 16-bit ID is zero-extended, and the IPv6 ID is the 32-bit Fragment header field. The protocol is the IPv4 protocol field, and zero for IPv6.

Exceptions
----------

Every condition met on the walk is collected, together with the MAC error flag, and the lowest nonzero code wins. A header that the walk did not reach raises nothing.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Code
     - Name
     - Condition
   * - 0
     - ``NONE``
     - no exception
   * - 1
     - ``MAC_ERROR``
     - ``hdr_mac_error`` is set
   * - 2
     - ``TRUNCATED``
     - a byte that the parser must read lies at index ``hdr_frame_len`` or above
   * - 3
     - ``BAD_IP``
     - IPv4 version or IHL, IPv4 total length, IPv6 version or IPv6 payload length, as above
   * - 4
     - ``L4_BEYOND``
     - a byte that the parser must read lies at index 128 or above while ``hdr_frame_len`` says it exists
   * - 5
     - ``UNSUPPORTED``
     - a third VLAN tag, a fifth IPv6 extension header, or a second Fragment header
   * - 6
     - ``FRAG_OVERLAP``
     - the fragment overlaps a range already received by its series, or breaks a rule of the series' ranges (see Fragment Table)
   * - 7
     - ``FRAG_RANGE_FULL``
     - the fragment would be its series' ninth disjoint range
   * - 8
     - ``FRAG_SET_FULL``
     - the fragment needs a new series and every way of its set holds a live series or is reserved
   * - 9
     - ``FRAG_PARK_FULL``
     - the fragment must wait and all 64 park slots are in use
   * - 10
     - ``FRAG_TIMEOUT``
     - the fragment was parked when its series timed out

Codes 1 to 5 come from the parser. The bytes that the parser must read are exactly those listed under Header Parsing, so ``L4_BEYOND`` applies to the outer headers whatever the key profile and RSS field set, and to the inner headers only for a port that uses them. Codes 6 to 10 come from the fragment table.

A header with a nonzero code never looks up the cache. Its key and RSS tuple are not used.

Cut headers
~~~~~~~~~~~

A header is cut by the frame when it ends past ``hdr_frame_len``, and cut by the window when its last byte lies at index 128 or above. The walk stops at a cut header. The header raises ``TRUNCATED`` when it is cut by the frame, whether or not it is also cut by the window, and ``L4_BEYOND`` when it is cut by the window alone.

When the field that gives a header's length lies at index 128 or above, the header is taken at its minimum length. That is 20 bytes for IPv4 and 8 bytes for a Hop-by-Hop, Routing or Destination Options header, and an Ethernet header ends with the first EtherType or TPID that lies there. An Options header that starts at byte 128 is therefore cut by the frame when ``hdr_frame_len`` is below 136, and by the window alone otherwise.

The version, IHL and length checks of an IP header that the walk reaches are made even when the rest of that header is cut, but only when the bytes they read lie below index 128. A check on bytes at index ``hdr_frame_len`` or above never shows, because the header is then cut by the frame and ``TRUNCATED`` is lower. An inner IPv4 header with a bad version at byte 124 that runs past byte 127 therefore raises ``BAD_IP``, while one cut by ``hdr_frame_len`` raises ``TRUNCATED``. An IP header at byte 128 gets no version or length check.

Precedence
~~~~~~~~~~

Two rules decide every case. The walk stops at the first cut header, at an IP header with a bad version or IHL, and at an unsupported header, so nothing after these raises a code. Among the codes raised, the lowest wins. The IPv4 total length and IPv6 payload length checks do not stop the walk, so they are the only ``BAD_IP`` conditions that can meet a code from a later header. The table lists every pair of parser codes that can meet on one frame, on either level.

.. list-table::
   :header-rows: 1
   :widths: 12 63 25

   * - Codes
     - Where they meet
     - Reported
   * - 1 and 2 to 5
     - any frame with ``hdr_mac_error`` set. The walk runs as usual
     - ``MAC_ERROR``
   * - 2 and 3
     - one IP header with a bad version, IHL or length that is also cut by the frame
     - ``TRUNCATED``
   * - 2 and 3
     - a failed IP length check, and a later header cut by the frame (the L4 header, the tunnel headers or any inner header)
     - ``TRUNCATED``
   * - 2 and 4
     - one header cut by both the frame and the window, for example an inner IPv4 header at byte 128 with ``hdr_frame_len`` below 148. Two different headers cannot meet, because the walk stops at the first cut one
     - ``TRUNCATED``
   * - 2 and 5
     - a third VLAN TPID, or a next header value that names a fifth Options header or a second Fragment header, inside a header that is cut by the frame. The walk stops at the cut header and does not reach the unsupported one
     - ``TRUNCATED``
   * - 3 and 4
     - one inner IP header whose checked bytes lie below index 128 and which is cut by the window alone
     - ``BAD_IP``
   * - 3 and 4
     - a failed IP length check, and a later header cut by the window alone, for example an outer IPv6 header with a payload length past the frame and an inner IPv4 header at byte 128 with ``hdr_frame_len`` of 148 or more
     - ``BAD_IP``
   * - 3 and 5
     - a failed IP length check, and a later unsupported header in the same extension chain or at the inner level
     - ``BAD_IP``

``L4_BEYOND`` and ``UNSUPPORTED`` cannot meet. The walk reaches an unsupported header only after reading every earlier header inside the window, and it stops there.

Fragment codes
~~~~~~~~~~~~~~

The fragment table checks a fragment at D in this order: set full, overlap, range full, park pool full. A fragment refused by one check changes nothing and goes through no later one. The lowest code wins here as well:

* ``FRAG_OVERLAP`` and ``FRAG_RANGE_FULL`` meet when a range overlaps a recorded one and the series already holds 8 ranges. ``FRAG_OVERLAP`` is reported.
* ``FRAG_SET_FULL`` meets neither, because a fragment without a series has no ranges to compare.
* ``FRAG_PARK_FULL`` applies only to a fragment that passed the three checks before it.
* ``FRAG_TIMEOUT`` goes only to a parked fragment, which passed every check when it was parked.

A header with a parser code keeps it and never gets a fragment code. A first fragment with a parser code other than ``MAC_ERROR`` goes through the same checks as a first fragment without one. When it fails one, nothing is recorded and nothing is written back. When it passes them, its range is recorded exactly as for a first fragment without a parser code, and its code becomes the series result at D. Its own result carries its parser code either way. Its range is taken from its length fields as given under Fragments, modulo 65,536, whichever parser check failed. A first fragment with ``BAD_IP`` from its own IP length check therefore has the range that its length fields give, also when that range runs past the frame or the payload length wraps below zero.

A non-first fragment without a parser code whose series holds a parser code from its first fragment goes through its own checks first. It gets code 6, 7, 8 or 9 when one applies, even though the series code is lower, and otherwise the series code. A parked fragment whose series times out gets ``FRAG_TIMEOUT`` whatever the series holds.

Flow Key
--------

The key is 328 bits (``cal_key_t``), listed from the most significant field:

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Field
     - Bits
     - Content
   * - ``src_addr``
     - 327:200
     - source address
   * - ``dst_addr``
     - 199:72
     - destination address
   * - ``src_port``
     - 71:56
     - L4 source port
   * - ``dst_port``
     - 55:40
     - L4 destination port
   * - ``protocol``
     - 39:32
     - upper-layer protocol
   * - ``vni``
     - 31:8
     - VxLAN VNI or NVGRE VSID
   * - ``meta.port``
     - 7:6
     - ``hdr_port``
   * - ``meta.profile``
     - 5:4
     - the port's configured key profile, 3 included
   * - ``meta.l3_type``
     - 3:2
     - 0 none, 1 IPv4, 2 IPv6
   * - ``meta.tunnel_type``
     - 1:0
     - 0 none, 1 VxLAN, 2 NVGRE

An IPv4 address sits in bits [31:0] of its 128-bit field with the upper bits zero. The first address byte on the wire is the most significant byte. Fields that the profile leaves out are zero.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Profile
     - Key content
   * - 0 ``OUTER``
     - outer addresses, outer ports (TCP and UDP only), outer protocol, ``vni`` zero, outer L3 type, tunnel type as recognized
   * - 1 ``INNER``
     - for a tunnel: inner addresses, inner ports (TCP and UDP only), inner protocol, VNI or VSID, inner L3 type, tunnel type. Without a tunnel: as ``OUTER``
   * - 2 ``L3``, 3
     - outer addresses, outer L3 type, tunnel type. Ports, protocol and ``vni`` are zero

The protocol is the IPv4 protocol field, or for IPv6 the upper-layer protocol at the end of the extension chain. A non-IP frame has a key with only ``meta`` set (port, profile, L3 type none, tunnel type none). A tunnel with a non-IP inner frame under ``PROFILE_INNER`` has ``meta`` and ``vni`` set, with L3 type none. A non-first fragment has zero ports, and its protocol comes from its IP header, or for IPv6 from its Fragment header's next header.

RSS
---

Each port has an RSS field set of five bits: ipv4, ipv6, tcp_4tuple, udp_4tuple and inner. The hashed level is the inner one when the inner bit is set and a tunnel was recognized, and the outer one otherwise.

* When the L3 type at that level is IPv4 and the ipv4 bit is set, or IPv6 and the ipv6 bit is set, the hash input is the 2-tuple.
* It is the 4-tuple instead when the protocol at that level is TCP with tcp_4tuple set, or UDP with udp_4tuple set, and the packet is not a fragment. Any fragment, first ones included, uses the 2-tuple. The 4-tuple also needs the ipv4 or ipv6 bit of its level, so with that bit clear the packet has no input. A packet counts as a fragment here when its outer IP header is one, or when the hashed level is inner and the inner IP header is one.
* Otherwise there is no input and the hash is zero.

The input bytes are the source address, the destination address (4 bytes each for IPv4, 16 for IPv6), then for a 4-tuple the source port and the destination port, all in network byte order. The input is 8, 12, 32 or 36 bytes long.

Toeplitz hash
~~~~~~~~~~~~~

Let K be the secret key as a bit string, with bit 0 the most significant bit of key byte 0, and let the input be a bit string in the same order. The 32-bit result starts at zero. For every input bit i that is one, the result is XORed with the 32-bit value K[i] .. K[i+31], with K[i] as its most significant bit. The RSS key is 40 bytes (320 bits), which covers a 36-byte input.

The queue is the indirection table entry selected by hash bits [6:0]. A header with no RSS input uses entry 0.

Double buffer
~~~~~~~~~~~~~

There are two copies of the RSS key and indirection table. One is active and is used by headers, the other is the shadow copy. Register writes go to the shadow copy and register reads return it. A write of 1 to ``RSS_CTRL[0]`` commits, which swaps active and shadow. Headers accepted after the commit cycle use the new active copy, and headers accepted in or before it use the old one.

The engine counts, for each copy, the headers that selected it at acceptance and have not yet read its indirection table. While the shadow copy's count is nonzero, a write to an RSS key or table register completes with ``pslverr`` and changes nothing (``RULE_STATUS`` is not changed either). ``STATUS.rss_shadow_free`` is high when that count is zero. It only falls with a commit, so software that sees it high may write the shadow copy. A commit is always accepted, because it changes neither copy. Whether headers with a parser exception are counted is not specified, so tests must poll ``STATUS.rss_shadow_free`` and not predict its timing.

Both copies reset to the same values. The key is the standard Toeplitz key, in bytes from byte 0::

   6d5a56da255b0ec24167253d43a38fb0d0ca2bcbae7b30b477cb2da38030f20c6a42b73bbeac01fa

Indirection table entry i resets to i.

Set Index Hashes
----------------

The cache and the fragment table are indexed by the same Toeplitz function with the 360-bit cache hash key. Its first 40 bytes reset to the RSS key above, and bytes 40 to 44 reset to ``6d5a56da25``.

* The cache set is bits [8:0] of the hash of the 41 key bytes, with key bits [327:320] as byte 0 and key bits [7:0] as byte 40.
* The fragment set is bits [5:0] of the hash of the 38 series key bytes in the order given under Fragments. The scope of an inner fragment is compared in the series but not hashed.

The cache hash key is written through ``CACHE_KEY0`` to ``CACHE_KEY11``, only while ``CTRL.enable`` is 0 and ``STATUS.engine_empty`` is 1. A write at any other time completes with ``pslverr`` and changes nothing. An accepted write clears every cache way and every fragment series, because they were placed by the old hash. Reads are allowed at any time.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 30 22 18 30

   * - Case
     - ``res_action``
     - ``res_rss_queue``
     - ``res_exception``
   * - hit or miss, a rule matches
     - the best rule's action
     - RSS queue
     - 0
   * - hit or miss, no rule matches
     - ``DEFAULT_ACTION``
     - RSS queue
     - 0
   * - parser exception
     - ``EXCEPTION_ACTION``
     - 0
     - the code
   * - fragment table exception
     - ``EXCEPTION_ACTION``
     - 0
     - the code
   * - non-first fragment, series result known
     - the series' action
     - the series' queue
     - 0
   * - non-first fragment, series result is an exception
     - ``EXCEPTION_ACTION``
     - 0
     - the series' code

The last three rows are described under Fragment Table.

A result with a nonzero exception code never carries a rule's action, and its header is never cached. The action of a hit or miss is read from the action RAM once, when the header's rule is known, so a later rule that reuses the index cannot change it. A write to ``DEFAULT_ACTION`` or ``EXCEPTION_ACTION`` applies to every header accepted after the write completes. For headers in flight at that time it may or may not apply, so a test that writes them under traffic accepts either value for those headers. A non-first fragment of a series whose first fragment left without an exception takes that fragment's action, which a later ``DEFAULT_ACTION`` write does not change.

Result Order
------------

Results of headers with equal keys and no exception leave in acceptance order. Order between different keys is free. Exception results are free relative to every other result.

Non-first fragments are the exception to this rule. A series' non-first fragments leave in their acceptance order, whether they leave at D or from the park pool. Their order relative to the series' first fragment, and to other headers, is free. A fragment refused with a code from 6 to 9 is not one of its series' fragments, and its order is free.

Three sources feed the result port register, at most one per cycle, in this order of priority:

1. results released by the miss tracker,
2. parked fragments released by the fragment table,
3. pipeline results from D (cache hits, parser exceptions and the fragment table's own results at D), in D order.

A source that is passed over keeps its result and tries again in the next cycle. Released miss results go first because a flow's later hits must leave behind its released chain. A result that carries a fragment write-back waits while the table cannot take the write-back (see Fragment Table), and no result from a lower source passes it in that time.

Rules
-----

A rule has an index (0 to 4,095), a priority (16 bits), a mask group (0 to 15), a 328-bit value and a 16-bit action. Each group has a 328-bit mask, all zero at reset, which matches every key. A rule matches a key when key AND mask equals value AND mask, with the mask of the rule's group. The value is stored masked. Two rules with the same group and the same masked value are duplicates.

The best rule is the matching rule with the largest priority. Among equal priorities the lower index wins. A header's action is the best rule's action, or ``DEFAULT_ACTION`` when no rule matches.

Commands
~~~~~~~~

Software writes the staging registers (``RULE_VALUE0`` to ``RULE_VALUE10``, ``RULE_INFO``, ``RULE_PRIORITY``, ``RULE_ACTION``) and then writes the command code to ``RULE_CMD``. Staging registers can be written at any time. A command uses the values they hold when its ``RULE_CMD`` write starts, and the bus cannot change them while the write is pending.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Code
     - Command
     - Uses
   * - 0
     - ``NONE``
     - refused with ``BAD_COMMAND``
   * - 1
     - ``INSERT``
     - index, group, priority, value, action
   * - 2
     - ``DELETE``
     - index
   * - 3
     - ``MASK``
     - group, and the value registers as the mask

The ``RULE_CMD`` write holds ``pready`` low for at most 32 cycles while the command is prepared, then completes. A command that succeeds completes without ``pslverr``. A command that fails completes with ``pslverr``, changes nothing, and leaves its code in ``RULE_STATUS``. The first condition in this order that applies gives the code:

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Code
     - Status
     - Condition
   * - 1
     - ``BUSY``
     - another command is in flight (``RULE_STATUS.busy``), or the init sweep has not finished
   * - 7
     - ``BAD_COMMAND``
     - command code 0
   * - 2
     - ``INDEX_USED``
     - insert to an index that holds a rule
   * - 3
     - ``INDEX_FREE``
     - delete of an index that holds no rule
   * - 4
     - ``DUPLICATE``
     - insert of a rule whose group and masked value equal a stored rule's
   * - 5
     - ``TABLE_FULL``
     - insert that finds no slot in the rule store
   * - 6
     - ``GROUP_BUSY``
     - mask write to a group that holds a rule
   * - 0
     - ``OK``
     - the command succeeded

``TABLE_FULL`` depends on placement inside the store and is not predicted here. The store must take 4,096 random rules over 16 masks without it, and tests that load random rules treat it as a failure.

A mask command that succeeds takes effect when its write completes. It does not start an update, and only headers matched against the group's rules could see it, of which there are none.

Update point
~~~~~~~~~~~~

The update point U of an insert or delete is the cycle in which its ``RULE_CMD`` write completes without ``pslverr``. Headers accepted in cycle U or earlier are classified under the old rule set, and headers accepted after U under the new one, wherever they are in the engine and however long their search takes. From U until the update commits, ``STATUS.update_busy`` and ``RULE_STATUS.busy`` are high, and every further command completes with ``BUSY``. One command is in flight at a time, and a command counts as in flight from its ``RULE_CMD`` write until commit. ``UPDATE_CYCLES`` is the number of cycles after U in which ``RULE_STATUS.busy`` was high, for the last committed update. Under 64-byte line-rate traffic an update must commit within 3,000 cycles.

Flow Cache Replacement
----------------------

The cache is invisible at the result port except through the counters. The reference model keeps the same replacement so that the counters can be compared exactly.

The cache has 512 sets of 4 ways, indexed by the cache set hash. A way is invalid, pending (its search is outstanding) or valid. Every header without an exception that the fragment table does not bypass (see Fragment Table) looks up its set at D, in acceptance order:

* A pending or valid way that holds the header's key is a hit and touches that way.
* Otherwise the header is a miss. The victim is the lowest-numbered invalid way, or the tree's way when none is invalid. The victim becomes pending with the new key (an install) and is touched. When the victim is pending, the header waits until that way's fill is written, so an install always replaces an invalid or a valid way.
* When the search of a pending way returns, the fill writes its result and the way becomes valid. No-match results are cached like any other.

Each set has a 3-bit tree, reset to zero. Bit 0 selects the half (0 for ways 0 and 1, 1 for ways 2 and 3), bit 1 selects within ways 0 and 1 (0 for way 0), and bit 2 within ways 2 and 3 (0 for way 2). A touch of way w sets the bits on w's path to point away from w, and leaves the other half's bit alone.

While a rule update is in flight, entries made stale by the update are invalidated or searched again, so counts are exact only for traffic without an update in flight.

Fragment Table
--------------

The fragment table gives non-first fragments, which carry no ports, the result of their series' first fragment. It decides each marked fragment at D, in the same cycle and in the same order as the cache.

The table holds 256 series in 64 sets of 4 ways, indexed by the fragment set hash. A series matches a fragment when its series key and scope are equal. Each series records up to 8 disjoint byte ranges, the total datagram length once the last fragment is seen, and the result once its first fragment's result is known. Up to 64 fragments can be parked across all series. A marked fragment without a parser exception is handled at D as follows.

* A fragment whose set holds no matching live series allocates one in a way that neither holds a live series nor is reserved. When every way of the set holds a live series or is reserved, it gets ``FRAG_SET_FULL``.
* The fragment's byte range is offset * 8 up to offset * 8 + payload length. The range gets ``FRAG_OVERLAP`` when it overlaps a recorded range (each starts before the other ends, so an empty range at byte p overlaps a range that starts before p and ends after p, and the other way round), when it is an empty range equal to a recorded empty range, when it ends beyond a known total length, or when it belongs to a last fragment (MF or M clear) and its end differs from a known total length or lies below the end of a recorded range. A range that would be the series' ninth disjoint range gets ``FRAG_RANGE_FULL``. Otherwise its range is recorded, and adjacent ranges merge.
* A series has one first fragment. A first fragment of a series that has already accepted a first fragment gets ``FRAG_OVERLAP``, whether or not either of them is empty, and writes nothing back. Every fragment of a series that receives the series result therefore receives the same one.
* A fragment that gets one of these codes changes nothing in the series.
* The first fragment is classified through the cache like any packet, and its result (action and queue, or exception code) is written back to its series when known.
* A non-first fragment whose series has a known result and no parked fragments leaves with that result. Otherwise it is parked, or gets ``FRAG_PARK_FULL`` when all 64 slots are in use. Parked fragments leave in acceptance order once the result is known. A series keeps its parked fragments in order after its result is known, so later fragments queue behind them.
* A series is freed when its ranges cover the whole datagram, its result is known and its parked list is empty. It is freed in the cycle in which the last of these comes to hold: at D of the fragment that completes it, when the table takes the write-back, or when its last parked fragment leaves the park pool.

We say that the table bypasses a header when it gives the header's result itself. It bypasses every non-first fragment without a parser exception, and a first fragment without a parser exception that gets a fragment table code. A bypassed header does not look up the cache. It installs and touches no way, takes no miss tracker entry and counts in none of ``HIT``, ``MISS``, ``MERGE`` and ``EVICT``. It leaves at D with a fragment table code or the series result, or it is parked. Every other header, first fragments included, looks up the cache as described under Flow Cache Replacement.

A first fragment without a parser exception that the table accepts carries the index of its series' entry through the cache. Its result is written back to the series when the result enters the result port register: for a hit after the action RAM read, and for a miss or merge when the miss tracker releases it. The written result is the one the first fragment leaves with (action and queue, exception code zero). The table takes one write-back per cycle and signals when it can take one. While it cannot, a first fragment's result waits in front of the port with the results behind it (see Result Order). The table holds the pipeline while its write-back queue fills and serves the queue ahead of new lookups, so the wait is bounded and no result or write-back is lost.

A first fragment whose series key could be read and whose result is a parser exception other than ``MAC_ERROR`` finds or allocates its series like any first fragment (see Fragment codes). When the table accepts it, its code becomes the series result at D, and the series' other fragments receive that code with ``EXCEPTION_ACTION`` and queue 0. A first fragment with ``MAC_ERROR`` and any non-first fragment with a parser exception leave with their own exception and leave the series unchanged.

Reservation
~~~~~~~~~~~

From the D cycle of a first fragment that carries its entry's index through the cache until the table has taken its write-back, that entry is reserved, and a reserved entry is never given to a new series. The table takes the write-back when the result enters the result port register, or, with a full write-back queue, a few cycles later. For a fragment decided at D, the entry is reserved up to and including the first cycle in which ``res_valid`` offers the first fragment's result, and no longer reserved from 64 cycles after that cycle. In between, whether it is still reserved is free. A reservation therefore lasts as long as the first fragment is inside the engine, and backpressure at the result port can stretch it without bound. While it lasts, its set has one way fewer for new series.

When a series is freed while its entry is reserved, by the sweep or by a lookup that finds it expired, its parked fragments leave with ``FRAG_TIMEOUT`` and the series matches no lookup, as for any freed series, but the entry stays reserved. The write-back that arrives later is dropped and ends the reservation. A write-back can therefore reach no series other than its own.

Timeouts
~~~~~~~~

Series age in ticks of ``FRAG_PRESCALE`` + 1 cycles. The age of a series is the number of ticks since the cycle in which it was allocated at D, and the series is expired from the first cycle in which its age exceeds ``FRAG_TIMEOUT``. That cycle lies between ``FRAG_TIMEOUT`` * (``FRAG_PRESCALE`` + 1) + 1 and (``FRAG_TIMEOUT`` + 1) * (``FRAG_PRESCALE`` + 1) cycles after the allocation. An expired series is not live. A lookup at D frees every expired series of its set, its own or another key's, and a way freed so can take the lookup's new series in the same cycle unless it is reserved. Otherwise a background sweep frees it, at the latest 1,538 cycles after the cycle in which it became expired, because the sweep visits every set that holds a live series at least once in every 1,536 cycles (64 sets of at most 24 cycles each). Each parked fragment of a freed series leaves with ``FRAG_TIMEOUT``, ``EXCEPTION_ACTION`` and queue 0. It is offered on ``res_valid`` at the latest 4 cycles after the cycle of the free (the lookup's D cycle, or the cycle in which the sweep frees the series), plus one cycle for every parked fragment offered before it from then on, plus one cycle for every cycle in between in which ``res_ready`` is low or the miss tracker offers a released result to the port.

A write to ``FRAG_TIMEOUT`` or ``FRAG_PRESCALE`` applies to every series allocated after it completes. A series that is live when the write completes may age by the old values or by the new ones, so it expires at a cycle between the bounds that the two give. A series that had reached the old timeout and was not yet freed may still be freed after a write that raises either value, or may stay live, and the outcome is free. Software that needs exact timeouts writes these registers while no series is live.

Registers
---------

A write completes in its first access-phase cycle, except a ``RULE_CMD`` write. A read holds ``pready`` low in its first access-phase cycle, while the read data is registered, and completes in the second. ``prdata``, ``pready`` and ``pslverr`` are driven from flops and from the update controller's answer, so no input port reaches them in the same cycle. The read data is taken in the first access-phase cycle. For a register that moves on its own (``STATUS``, ``RULE_STATUS.busy``, ``UPDATE_CYCLES``) it is the value of that cycle, and the counter words follow the rules under Counters. A write with ``pstrb`` other than 4'b1111, a write to a read-only register and any access to an unmapped address complete with ``pslverr``, have no effect, and read zero. Bits not listed read zero and ignore writes. ``RSS_CTRL`` and ``RULE_CMD`` read zero without error. Every register works from the first cycle after reset.

.. list-table::
   :header-rows: 1
   :widths: 10 22 38 10 20

   * - Address
     - Name
     - Fields
     - Access
     - Reset
   * - 0x000
     - ``ID``
     - [31:16] device 0xCA1F, [15:8] major version, [7:0] minor version (1.0)
     - RO
     - 0xCA1F0100
   * - 0x004
     - ``CTRL``
     - [0] enable, [1] clear counters (reads 0)
     - RW
     - 0
   * - 0x008
     - ``STATUS``
     - [0] init_done, [1] update_busy, [2] rss_shadow_free, [3] rss_active_bank, [4] engine_empty
     - RO
     - see below
   * - 0x00C
     - ``VXLAN_PORT``
     - [15:0] VxLAN UDP destination port
     - RW
     - 4789
   * - 0x010 + 4p
     - ``PORT_CFG0`` to ``PORT_CFG3``
     - [1:0] key profile, [8] ipv4, [9] ipv6, [10] tcp_4tuple, [11] udp_4tuple, [12] inner
     - RW
     - 0
   * - 0x020
     - ``DEFAULT_ACTION``
     - [15:0] action when no rule matches
     - RW
     - 0
   * - 0x024
     - ``EXCEPTION_ACTION``
     - [15:0] action of exception results
     - RW
     - 0
   * - 0x028
     - ``FRAG_TIMEOUT``
     - [15:0] series lifetime in ticks
     - RW
     - 1000
   * - 0x02C
     - ``FRAG_PRESCALE``
     - [15:0] cycles per tick, minus one
     - RW
     - 383
   * - 0x030
     - ``RSS_CTRL``
     - [0] commit (write 1)
     - WO
     - 0
   * - 0x040 + 4i
     - ``RSS_KEY0`` to ``RSS_KEY9``
     - shadow key bytes 4i to 4i+3, byte 4i in [31:24]
     - RW
     - standard key
   * - 0x080 + 4j
     - ``RSS_TABLE0`` to ``RSS_TABLE31``
     - shadow entry 4j+k in [8k+6:8k], k = 0 to 3
     - RW
     - entry i = i
   * - 0x100 + 4i
     - ``CACHE_KEY0`` to ``CACHE_KEY11``
     - cache hash key bytes 4i to 4i+3, byte 4i in [31:24], word 11 holds only byte 44
     - RW
     - see Set Index Hashes
   * - 0x200 + 4i
     - ``RULE_VALUE0`` to ``RULE_VALUE10``
     - key bits [32i+31:32i], word 10 holds bits [327:320] in [7:0]
     - RW
     - 0
   * - 0x230
     - ``RULE_INFO``
     - [11:0] index, [19:16] group
     - RW
     - 0
   * - 0x234
     - ``RULE_PRIORITY``
     - [15:0] priority
     - RW
     - 0
   * - 0x238
     - ``RULE_ACTION``
     - [15:0] action
     - RW
     - 0
   * - 0x23C
     - ``RULE_CMD``
     - [1:0] command
     - WO
     - 0
   * - 0x240
     - ``RULE_STATUS``
     - [3:0] status of the last completed command, [8] busy
     - RO
     - 0
   * - 0x244
     - ``UPDATE_CYCLES``
     - [31:0] cycles after U with ``RULE_STATUS.busy`` high, last committed update
     - RO
     - 0
   * - 0x400 + 8c
     - ``COUNTER0_LO`` to ``COUNTER11_LO``
     - [31:0] bits [31:0] of counter c
     - RW
     - 0
   * - 0x404 + 8c
     - ``COUNTER0_HI`` to ``COUNTER11_HI``
     - [31:0] high-word latch of counter c on read, bits [63:32] of counter c on write
     - RW
     - 0

The addresses from 0x030 to 0x12F that are not listed above are unmapped, like every other address not in the table.

``CTRL.enable`` only gates acceptance. Headers already accepted when it is cleared are completed. ``STATUS.init_done`` rises when the init sweep ends. ``STATUS.rss_active_bank`` is 0 at reset and toggles with every commit. ``STATUS.engine_empty`` is high when every accepted header has had its result transferred, no cache fill or rule search is outstanding, and no fragment is parked. After reset, ``STATUS`` reads ``rss_shadow_free`` and ``engine_empty`` high, and ``init_done`` once the sweep has finished.

The reset words of ``RSS_KEY0`` to ``RSS_KEY9``, and of ``CACHE_KEY0`` to ``CACHE_KEY9``, are 0x6D5A56DA, 0x255B0EC2, 0x4167253D, 0x43A38FB0, 0xD0CA2BCB, 0xAE7B30B4, 0x77CB2DA3, 0x8030F20C, 0x6A42B73B and 0xBEAC01FA. ``CACHE_KEY10`` resets to 0x6D5A56DA and ``CACHE_KEY11`` to 0x25000000. ``RSS_TABLE0`` resets to 0x03020100.

Counters
~~~~~~~~

Every event counter is 64 bits and wraps. Counter c (0 to 11) has its low word ``COUNTERc_LO`` at 0x400 + 8c and its high word ``COUNTERc_HI`` at 0x404 + 8c. Each counter has its own high-word latch, which reset clears.

* A read of ``COUNTERc_LO`` returns bits [31:0] of counter c and copies bits [63:32] of the same count into the latch of counter c. A read of ``COUNTERc_HI`` returns the latch. A read of the low word followed by a read of the high word therefore gives one consistent 64-bit value, the count at the start of the cycle in which the low word read completes. An event in that cycle is counted but is not part of the value read.
* A write to ``COUNTERc_LO`` sets bits [31:0] and keeps bits [63:32], and a write to ``COUNTERc_HI`` sets bits [63:32] and keeps bits [31:0], so software can preload a counter. An event of counter c in the cycle in which such a write completes is lost. The written word takes the written value, and the other word keeps its value from before that cycle.
* A write of 1 to ``CTRL[1]`` clears every counter in the cycle in which the write completes, and an event in that cycle is lost.
* Writes and the clear do not change the latches. A read of ``COUNTERc_HI`` after a write to it returns the latch, not the written value.
* A write with ``pstrb`` other than 4'b1111 completes with ``pslverr`` and changes neither the counter nor the latch.

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - c
     - Counter
     - Counts
   * - 0
     - ``HIT``
     - lookups that found their key in a valid or pending way, merges included
   * - 1
     - ``MISS``
     - lookups that installed a way
   * - 2
     - ``MERGE``
     - hits that joined an outstanding miss (a subset of ``HIT``)
   * - 3
     - ``FILL``
     - fills written, each setting a way valid
   * - 4
     - ``EVICT``
     - installs that replaced a valid way
   * - 5
     - ``EXCEPTION``
     - results transferred with a nonzero exception code
   * - 6
     - ``FRAG_TIMEOUT``
     - results transferred with ``FRAG_TIMEOUT``
   * - 7
     - ``HEADER``
     - headers accepted
   * - 8
     - ``RESULT``
     - results transferred
   * - 9
     - ``SEARCH``
     - rule searches started
   * - 10
     - ``PROBE``
     - group probes issued
   * - 11
     - ``STALL``
     - cycles with ``hdr_valid`` high and ``hdr_ready`` low

With no update in flight, ``HIT``, ``MISS``, ``EVICT`` and, once the engine is empty, ``FILL`` equal the reference model's counts. ``MERGE`` depends on search timing and lies between zero and ``HIT``. ``SEARCH`` and ``PROBE`` depend on the store and are reported, not predicted.

Reset
-----

``rst_n`` asserts asynchronously, and its deassertion is synchronized inside the engine. The fragment table shares the engine reset, so its series, parked fragments and queued write-backs are cleared in the same cycle as the cache and the miss tracker. The synchronized reset ends with the second rising edge of ``clk`` after ``rst_n`` rises, and no counter counts an event before then. While ``rst_n`` is low, and until the synchronized reset ends, ``hdr_ready``, ``pready`` and ``res_valid`` are low, so no port accepts or offers a transfer. A header or an APB access offered during that time waits. The APB master must keep such an access on the bus, because the engine takes its access phase from the bus signals of the cycle before.

Reset clears the cache and fragment table state, the RSS copies, the cache hash key and every register to their reset values. The rule store and action RAM are cleared by an init sweep of at most 4,096 cycles that starts when reset ends. Until the sweep ends, ``hdr_ready`` stays low and rule commands complete with ``BUSY``, while every other register access works from the first cycle after reset. The engine leaves reset disabled, and software sets ``CTRL.enable`` after configuring it. A reset in mid-traffic drops every header in flight without a result, parked fragments included.

Concurrent Requests
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - a header accepted in the cycle a configuration write completes (``PORT_CFG``, ``VXLAN_PORT``, ``RSS_CTRL`` commit)
     - the header uses the old values
   * - a header accepted in cycle U
     - the header uses the old rule set, a header accepted in U + 1 the new one. Headers accepted while the ``RULE_CMD`` write is pending also use the old rule set
   * - two APB writes around U
     - APB completes one access at a time, so the writes are ordered, and no other write can complete in cycle U. Each write applies to headers accepted after its own completion cycle
   * - a second ``RULE_CMD`` write after U
     - ``BUSY`` until commit, whatever the command
   * - a staging register write before or after a ``RULE_CMD`` write
     - a write completed before the command write is used by it. A write after it has no effect on the command in flight and is used by the next command
   * - a delete and a later insert reusing its index
     - the insert gets ``BUSY`` until the delete commits, then succeeds
   * - a mask write and an insert to the same group
     - only one command is in flight, so the second gets ``BUSY``. After the insert commits the group holds a rule, and a mask write gets ``GROUP_BUSY``. An insert after a mask write uses the new mask
   * - an RSS shadow write and a commit
     - APB serializes them. A write after a commit goes to the new shadow copy and gets ``pslverr`` until ``rss_shadow_free`` is high. A write before a commit is in the copy that the commit makes active
   * - a counter clear and an event in one cycle
     - the event is lost
   * - a ``COUNTERc_LO`` or ``COUNTERc_HI`` write and an event of counter c in one cycle
     - the event is lost. The written word takes the written value and the other word keeps its value from before that cycle
   * - a ``COUNTERc_LO`` read and an event of counter c in one cycle
     - the read returns, and the latch takes, the count before the event. The event is counted
   * - a counter write or clear between a ``COUNTERc_LO`` read and a ``COUNTERc_HI`` read
     - the high word read returns the latch taken at the low word read
   * - a ``DEFAULT_ACTION`` or ``EXCEPTION_ACTION`` write and headers in flight
     - order free for those headers
   * - a cache hash key write while enabled or not empty
     - ``pslverr``, no effect
   * - ``CTRL.enable`` cleared while ``hdr_valid`` is high
     - a header accepted in the cycle the write completes is processed, and ``hdr_ready`` is low from the next cycle
   * - a first fragment's write-back and the timeout of its series
     - order free. Each parked fragment leaves exactly once, with the series result or with ``FRAG_TIMEOUT``. A write-back that arrives after the series was freed is dropped and ends the entry's reservation
   * - a fragment that needs a new series and a reserved entry in its set
     - the reserved entry is not given to it, and it gets ``FRAG_SET_FULL`` when no other way is free (see Reservation)
   * - a released miss result, a parked fragment and a pipeline result for the result port
     - the miss tracker's result goes first, then the parked fragment, then the pipeline result (see Result Order)
   * - a first fragment's write-back and a full write-back queue in the fragment table
     - the first fragment's result and every result behind it wait until the table can take the write-back, then the result and its write-back go in one cycle
