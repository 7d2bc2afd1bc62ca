// ----------------------------------------------------------------------------
// dn_roce_pkg.sv
// RoCEv2 frame builder, parser and ICRC reference
// ----------------------------------------------------------------------------
// BTH, AETH and the opcode values follow scapy's RoCE layer (scapy.contrib.roce).
// RETH, ImmDt, AtomicETH and AtomicAckETH are absent there and follow the
// InfiniBand dissector field list of tshark (infiniband.reth, .immdt,
// .atomiceth, .atomicacketh).
package dn_roce_pkg;

  import dn_tb_pkg::*;

  // --------------------------------------------------------------------------
  // Opcodes, reliable connection
  // --------------------------------------------------------------------------
  localparam bit [7:0] OP_SEND_FIRST           = 8'h00;
  localparam bit [7:0] OP_SEND_MIDDLE          = 8'h01;
  localparam bit [7:0] OP_SEND_LAST            = 8'h02;
  localparam bit [7:0] OP_SEND_LAST_IMM        = 8'h03;
  localparam bit [7:0] OP_SEND_ONLY            = 8'h04;
  localparam bit [7:0] OP_SEND_ONLY_IMM        = 8'h05;
  localparam bit [7:0] OP_WRITE_FIRST          = 8'h06;
  localparam bit [7:0] OP_WRITE_MIDDLE         = 8'h07;
  localparam bit [7:0] OP_WRITE_LAST           = 8'h08;
  localparam bit [7:0] OP_WRITE_LAST_IMM       = 8'h09;
  localparam bit [7:0] OP_WRITE_ONLY           = 8'h0a;
  localparam bit [7:0] OP_WRITE_ONLY_IMM       = 8'h0b;
  localparam bit [7:0] OP_READ_REQUEST         = 8'h0c;
  localparam bit [7:0] OP_READ_RESPONSE_FIRST  = 8'h0d;
  localparam bit [7:0] OP_READ_RESPONSE_MIDDLE = 8'h0e;
  localparam bit [7:0] OP_READ_RESPONSE_LAST   = 8'h0f;
  localparam bit [7:0] OP_READ_RESPONSE_ONLY   = 8'h10;
  localparam bit [7:0] OP_ACKNOWLEDGE          = 8'h11;
  localparam bit [7:0] OP_ATOMIC_ACKNOWLEDGE   = 8'h12;
  localparam bit [7:0] OP_COMPARE_SWAP         = 8'h13;
  localparam bit [7:0] OP_FETCH_ADD            = 8'h14;
  localparam bit [7:0] OP_LAST_KNOWN           = OP_FETCH_ADD;

  // --------------------------------------------------------------------------
  // Header constants
  // --------------------------------------------------------------------------
  localparam bit [15:0]   ETHERTYPE_IPV4       = 16'h0800;
  localparam bit [15:0]   ETHERTYPE_IPV6       = 16'h86dd;
  localparam bit [15:0]   ETHERTYPE_VLAN       = 16'h8100;
  localparam bit [7:0]    IP_PROTOCOL_UDP      = 8'd17;
  localparam bit [15:0]   ROCE_UDP_PORT        = 16'd4791;

  localparam int unsigned ETH_BYTES            = 14;
  localparam int unsigned VLAN_BYTES           = 4;
  localparam int unsigned IPV4_BYTES           = 20;
  localparam int unsigned IPV6_BYTES           = 40;
  localparam int unsigned UDP_BYTES            = 8;
  localparam int unsigned BTH_BYTES            = 12;
  localparam int unsigned RETH_BYTES           = 16;
  localparam int unsigned AETH_BYTES           = 4;
  localparam int unsigned IMMDT_BYTES          = 4;
  localparam int unsigned ATOMIC_ETH_BYTES     = 28;
  localparam int unsigned ATOMIC_ACK_ETH_BYTES = 8;
  localparam int unsigned ICRC_BYTES           = 4;
  localparam int unsigned MIN_FRAME_BYTES      = 60;

  localparam bit [31:0]   CRC32_POLY_REFLECTED = 32'hedb8_8320;

  // --------------------------------------------------------------------------
  // Header presence by opcode
  // --------------------------------------------------------------------------
  function automatic bit opcode_known(bit [7:0] opcode);
    return opcode <= OP_LAST_KNOWN;
  endfunction

  function automatic bit has_reth(bit [7:0] opcode);
    return opcode inside {OP_WRITE_FIRST, OP_WRITE_ONLY, OP_WRITE_ONLY_IMM, OP_READ_REQUEST};
  endfunction

  function automatic bit has_immdt(bit [7:0] opcode);
    return opcode inside {OP_SEND_LAST_IMM, OP_SEND_ONLY_IMM, OP_WRITE_LAST_IMM,
                          OP_WRITE_ONLY_IMM};
  endfunction

  function automatic bit has_aeth(bit [7:0] opcode);
    return opcode inside {OP_READ_RESPONSE_FIRST, OP_READ_RESPONSE_LAST,
                          OP_READ_RESPONSE_ONLY, OP_ACKNOWLEDGE, OP_ATOMIC_ACKNOWLEDGE};
  endfunction

  function automatic bit has_atomic_eth(bit [7:0] opcode);
    return opcode inside {OP_COMPARE_SWAP, OP_FETCH_ADD};
  endfunction

  function automatic bit has_atomic_ack_eth(bit [7:0] opcode);
    return opcode == OP_ATOMIC_ACKNOWLEDGE;
  endfunction

  function automatic bit has_payload(bit [7:0] opcode);
    return !(opcode inside {OP_READ_REQUEST, OP_ACKNOWLEDGE, OP_ATOMIC_ACKNOWLEDGE,
                            OP_COMPARE_SWAP, OP_FETCH_ADD});
  endfunction

  function automatic string opcode_name(bit [7:0] opcode);
    case (opcode)
      OP_SEND_FIRST:           return "SEND_FIRST";
      OP_SEND_MIDDLE:          return "SEND_MIDDLE";
      OP_SEND_LAST:            return "SEND_LAST";
      OP_SEND_LAST_IMM:        return "SEND_LAST_WITH_IMMEDIATE";
      OP_SEND_ONLY:            return "SEND_ONLY";
      OP_SEND_ONLY_IMM:        return "SEND_ONLY_WITH_IMMEDIATE";
      OP_WRITE_FIRST:          return "RDMA_WRITE_FIRST";
      OP_WRITE_MIDDLE:         return "RDMA_WRITE_MIDDLE";
      OP_WRITE_LAST:           return "RDMA_WRITE_LAST";
      OP_WRITE_LAST_IMM:       return "RDMA_WRITE_LAST_WITH_IMMEDIATE";
      OP_WRITE_ONLY:           return "RDMA_WRITE_ONLY";
      OP_WRITE_ONLY_IMM:       return "RDMA_WRITE_ONLY_WITH_IMMEDIATE";
      OP_READ_REQUEST:         return "RDMA_READ_REQUEST";
      OP_READ_RESPONSE_FIRST:  return "RDMA_READ_RESPONSE_FIRST";
      OP_READ_RESPONSE_MIDDLE: return "RDMA_READ_RESPONSE_MIDDLE";
      OP_READ_RESPONSE_LAST:   return "RDMA_READ_RESPONSE_LAST";
      OP_READ_RESPONSE_ONLY:   return "RDMA_READ_RESPONSE_ONLY";
      OP_ACKNOWLEDGE:          return "ACKNOWLEDGE";
      OP_ATOMIC_ACKNOWLEDGE:   return "ATOMIC_ACKNOWLEDGE";
      OP_COMPARE_SWAP:         return "COMPARE_SWAP";
      OP_FETCH_ADD:            return "FETCH_ADD";
      default:                 return $sformatf("OPCODE_%02x", opcode);
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Byte helpers
  // --------------------------------------------------------------------------
  function automatic void push_be(ref dn_bytes_t data, input bit [127:0] value,
                                  input int unsigned count);
    for (int i = int'(count) - 1; i >= 0; i--) begin
      data.push_back(value[8*i+:8]);
    end
  endfunction

  function automatic bit [127:0] get_be(const ref dn_bytes_t data, input int unsigned offset,
                                        input int unsigned count);
    bit [127:0] value;
    value = '0;
    for (int unsigned i = 0; i < count; i++) begin
      value = (value << 8) | 128'(data[offset+i]);
    end
    return value;
  endfunction

  // --------------------------------------------------------------------------
  // Checksums
  // --------------------------------------------------------------------------
  // Reflected CRC-32 a byte at a time from a table, as in the Ethernet FCS.
  // The table is built on first use, because 4 KB frames make the bitwise
  // loop dominate a long run.
  bit [31:0] crc32_table[256];
  bit        crc32_table_ready = 1'b0;

  function automatic void crc32_build_table();
    bit [31:0] crc;
    for (int value = 0; value < 256; value++) begin
      crc = 32'(value);
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[0] ? ((crc >> 1) ^ CRC32_POLY_REFLECTED) : (crc >> 1);
      end
      crc32_table[value] = crc;
    end
    crc32_table_ready = 1'b1;
  endfunction

  function automatic bit [31:0] crc32_update(bit [31:0] crc, byte unsigned value);
    if (!crc32_table_ready) begin
      crc32_build_table();
    end
    return (crc >> 8) ^ crc32_table[(crc[7:0] ^ value)];
  endfunction

  function automatic bit [31:0] crc32(const ref dn_bytes_t data);
    bit [31:0] crc;
    crc = 32'hffff_ffff;
    foreach (data[i]) begin
      crc = crc32_update(crc, data[i]);
    end
    return ~crc;
  endfunction

  function automatic bit [15:0] ipv4_checksum(const ref dn_bytes_t data,
                                              input int unsigned offset);
    bit [31:0] sum;
    sum = 0;
    for (int unsigned i = 0; i < IPV4_BYTES; i += 2) begin
      if (i != 10) begin
        sum += {data[offset+i], data[offset+i+1]};
      end
    end
    sum = (sum & 32'hffff) + (sum >> 16);
    sum = (sum & 32'hffff) + (sum >> 16);
    return ~sum[15:0];
  endfunction

  // ICRC over a frame whose IP packet starts at ip_offset and ends, ICRC
  // included, at ip_end. The variant fields are taken as ones and 8 bytes of
  // ones stand in for the LRH.
  function automatic bit [31:0] compute_icrc(const ref dn_bytes_t frame,
                                             input int unsigned ip_offset,
                                             input int unsigned ip_end);
    bit [31:0]   crc;
    bit          ipv6;
    int unsigned udp_offset;
    int unsigned bth_offset;
    byte unsigned value;

    ipv6       = (frame[ip_offset][7:4] == 4'd6);
    udp_offset = ipv6 ? ip_offset + IPV6_BYTES : ip_offset + 4 * frame[ip_offset][3:0];
    bth_offset = udp_offset + UDP_BYTES;

    crc = 32'hffff_ffff;
    for (int i = 0; i < 8; i++) begin
      crc = crc32_update(crc, 8'hff);
    end
    for (int unsigned i = ip_offset; i < ip_end - ICRC_BYTES; i++) begin
      value = frame[i];
      if (ipv6) begin
        if (i == ip_offset) begin
          value = value | 8'h0f;
        end else if ((i >= ip_offset + 1 && i <= ip_offset + 3) || i == ip_offset + 7) begin
          value = 8'hff;
        end
      end else if (i == ip_offset + 1 || i == ip_offset + 8 || i == ip_offset + 10 ||
                   i == ip_offset + 11) begin
        value = 8'hff;
      end
      if (i == udp_offset + 6 || i == udp_offset + 7 || i == bth_offset + 4) begin
        value = 8'hff;
      end
      crc = crc32_update(crc, value);
    end
    return ~crc;
  endfunction

  // --------------------------------------------------------------------------
  // Packet
  // --------------------------------------------------------------------------
  class dn_roce_packet;
    // Ethernet
    bit [47:0]   eth_dst             = 48'h02_00_00_00_00_02;
    bit [47:0]   eth_src             = 48'h02_00_00_00_00_01;
    bit          vlan_present        = 0;
    bit [2:0]    vlan_pcp            = 0;
    bit          vlan_dei            = 0;
    bit [11:0]   vlan_vid            = 0;

    // IP, TOS and TTL double as IPv6 traffic class and hop limit
    bit          ipv6                = 0;
    bit [7:0]    ip_tos              = 0;
    bit [7:0]    ip_ttl              = 8'd64;
    bit [15:0]   ipv4_id             = 0;
    bit [15:0]   ipv4_flags_fragment = 16'h4000;
    bit [15:0]   ipv4_checksum_value = 0;
    bit [31:0]   ipv4_src            = 32'h0a00_0001;
    bit [31:0]   ipv4_dst            = 32'h0a00_0002;
    bit [19:0]   ipv6_flow_label     = 0;
    bit [127:0]  ipv6_src            = 128'hfd00_0000_0000_0000_0000_0000_0000_0001;
    bit [127:0]  ipv6_dst            = 128'hfd00_0000_0000_0000_0000_0000_0000_0002;

    // UDP
    bit [15:0]   udp_sport           = 16'hc000;
    bit [15:0]   udp_dport           = ROCE_UDP_PORT;
    bit [15:0]   udp_checksum        = 0;

    // BTH
    bit [7:0]    opcode              = OP_SEND_ONLY;
    bit          solicited           = 0;
    bit          migreq              = 0;
    bit [1:0]    padcount            = 0;
    bit [3:0]    tver                = 0;
    bit [15:0]   pkey                = 16'hffff;
    bit          fecn                = 0;
    bit          becn                = 0;
    bit [5:0]    resv6               = 0;
    bit [23:0]   dqpn                = 0;
    bit          ackreq              = 0;
    bit [6:0]    resv7               = 0;
    bit [23:0]   psn                 = 0;

    // extended headers
    bit [63:0]   reth_va             = 0;
    bit [31:0]   reth_rkey           = 0;
    bit [31:0]   reth_dmalen         = 0;
    bit [7:0]    aeth_syndrome       = 0;
    bit [23:0]   aeth_msn            = 0;
    bit [31:0]   immdt               = 0;
    bit [63:0]   atomic_va           = 0;
    bit [31:0]   atomic_rkey         = 0;
    bit [63:0]   atomic_swap_add     = 0;
    bit [63:0]   atomic_compare      = 0;
    bit [63:0]   atomic_orig         = 0;

    dn_bytes_t   payload;

    // Set by pack() and unpack(). With icrc_override, pack() writes icrc as is.
    bit [31:0]   icrc                = 0;
    bit          icrc_override       = 0;
    bit          icrc_ok             = 0;
    bit          ipv4_checksum_ok    = 0;
    bit          pad_to_minimum      = 0;

    // A prediction whose AETH MSN the specification leaves open
    bit          msn_free            = 0;

    // A prediction whose atomic original value depends on a free order
    bit          orig_free           = 0;

    function dn_roce_packet copy();
      dn_roce_packet other;
      other = new();
      other.eth_dst             = eth_dst;
      other.eth_src             = eth_src;
      other.vlan_present        = vlan_present;
      other.vlan_pcp            = vlan_pcp;
      other.vlan_dei            = vlan_dei;
      other.vlan_vid            = vlan_vid;
      other.ipv6                = ipv6;
      other.ip_tos              = ip_tos;
      other.ip_ttl              = ip_ttl;
      other.ipv4_id             = ipv4_id;
      other.ipv4_flags_fragment = ipv4_flags_fragment;
      other.ipv4_checksum_value = ipv4_checksum_value;
      other.ipv4_src            = ipv4_src;
      other.ipv4_dst            = ipv4_dst;
      other.ipv6_flow_label     = ipv6_flow_label;
      other.ipv6_src            = ipv6_src;
      other.ipv6_dst            = ipv6_dst;
      other.udp_sport           = udp_sport;
      other.udp_dport           = udp_dport;
      other.udp_checksum        = udp_checksum;
      other.opcode              = opcode;
      other.solicited           = solicited;
      other.migreq              = migreq;
      other.padcount            = padcount;
      other.tver                = tver;
      other.pkey                = pkey;
      other.fecn                = fecn;
      other.becn                = becn;
      other.resv6               = resv6;
      other.dqpn                = dqpn;
      other.ackreq              = ackreq;
      other.resv7               = resv7;
      other.psn                 = psn;
      other.reth_va             = reth_va;
      other.reth_rkey           = reth_rkey;
      other.reth_dmalen         = reth_dmalen;
      other.aeth_syndrome       = aeth_syndrome;
      other.aeth_msn            = aeth_msn;
      other.immdt               = immdt;
      other.atomic_va           = atomic_va;
      other.atomic_rkey         = atomic_rkey;
      other.atomic_swap_add     = atomic_swap_add;
      other.atomic_compare      = atomic_compare;
      other.atomic_orig         = atomic_orig;
      other.payload             = payload;
      other.msn_free            = msn_free;
      other.orig_free           = orig_free;
      other.icrc                = icrc;
      other.icrc_override       = icrc_override;
      other.icrc_ok             = icrc_ok;
      other.ipv4_checksum_ok    = ipv4_checksum_ok;
      other.pad_to_minimum      = pad_to_minimum;
      return other;
    endfunction

    // ------------------------------------------------------------------------
    // Transport headers and payload
    // ------------------------------------------------------------------------
    function dn_bytes_t pack_transport();
      dn_bytes_t data;
      int unsigned pad;

      pad      = (4 - payload.size() % 4) % 4;
      padcount = 2'(pad);

      data.push_back(opcode);
      data.push_back({solicited, migreq, padcount, tver});
      push_be(data, 128'(pkey), 2);
      data.push_back({fecn, becn, resv6});
      push_be(data, 128'(dqpn), 3);
      data.push_back({ackreq, resv7});
      push_be(data, 128'(psn), 3);

      if (has_reth(opcode)) begin
        push_be(data, 128'(reth_va), 8);
        push_be(data, 128'(reth_rkey), 4);
        push_be(data, 128'(reth_dmalen), 4);
      end
      if (has_atomic_eth(opcode)) begin
        push_be(data, 128'(atomic_va), 8);
        push_be(data, 128'(atomic_rkey), 4);
        push_be(data, 128'(atomic_swap_add), 8);
        push_be(data, 128'(atomic_compare), 8);
      end
      if (has_aeth(opcode)) begin
        data.push_back(aeth_syndrome);
        push_be(data, 128'(aeth_msn), 3);
      end
      if (has_atomic_ack_eth(opcode)) begin
        push_be(data, 128'(atomic_orig), 8);
      end
      if (has_immdt(opcode)) begin
        push_be(data, 128'(immdt), 4);
      end

      foreach (payload[i]) begin
        data.push_back(payload[i]);
      end
      repeat (pad) data.push_back(8'h00);
      return data;
    endfunction

    // ------------------------------------------------------------------------
    // Whole frame
    // ------------------------------------------------------------------------
    function dn_bytes_t pack();
      dn_bytes_t   frame;
      dn_bytes_t   transport;
      int unsigned ip_offset;
      int unsigned udp_length;
      int unsigned ip_end;

      transport  = pack_transport();
      udp_length = UDP_BYTES + transport.size() + ICRC_BYTES;

      // Ethernet
      push_be(frame, 128'(eth_dst), 6);
      push_be(frame, 128'(eth_src), 6);
      if (vlan_present) begin
        push_be(frame, 128'(ETHERTYPE_VLAN), 2);
        push_be(frame, 128'({vlan_pcp, vlan_dei, vlan_vid}), 2);
      end
      push_be(frame, 128'(ipv6 ? ETHERTYPE_IPV6 : ETHERTYPE_IPV4), 2);
      ip_offset = frame.size();

      // IP
      if (ipv6) begin
        frame.push_back({4'd6, ip_tos[7:4]});
        frame.push_back({ip_tos[3:0], ipv6_flow_label[19:16]});
        push_be(frame, 128'(ipv6_flow_label[15:0]), 2);
        push_be(frame, 128'(udp_length), 2);
        frame.push_back(IP_PROTOCOL_UDP);
        frame.push_back(ip_ttl);
        push_be(frame, ipv6_src, 16);
        push_be(frame, ipv6_dst, 16);
      end else begin
        frame.push_back(8'h45);
        frame.push_back(ip_tos);
        push_be(frame, 128'(IPV4_BYTES + udp_length), 2);
        push_be(frame, 128'(ipv4_id), 2);
        push_be(frame, 128'(ipv4_flags_fragment), 2);
        frame.push_back(ip_ttl);
        frame.push_back(IP_PROTOCOL_UDP);
        push_be(frame, 128'(0), 2);
        push_be(frame, 128'(ipv4_src), 4);
        push_be(frame, 128'(ipv4_dst), 4);
        ipv4_checksum_value   = ipv4_checksum(frame, ip_offset);
        frame[ip_offset + 10] = ipv4_checksum_value[15:8];
        frame[ip_offset + 11] = ipv4_checksum_value[7:0];
        ipv4_checksum_ok      = 1'b1;
      end

      // UDP and transport
      push_be(frame, 128'(udp_sport), 2);
      push_be(frame, 128'(udp_dport), 2);
      push_be(frame, 128'(udp_length), 2);
      push_be(frame, 128'(udp_checksum), 2);
      foreach (transport[i]) begin
        frame.push_back(transport[i]);
      end

      // ICRC, least significant byte first
      repeat (ICRC_BYTES) frame.push_back(8'h00);
      ip_end = frame.size();
      if (!icrc_override) begin
        icrc    = compute_icrc(frame, ip_offset, ip_end);
        icrc_ok = 1'b1;
      end
      for (int i = 0; i < 4; i++) begin
        frame[ip_end - ICRC_BYTES + i] = icrc[8*i+:8];
      end

      if (pad_to_minimum) begin
        while (frame.size() < MIN_FRAME_BYTES) begin
          frame.push_back(8'h00);
        end
      end
      return frame;
    endfunction

    // ------------------------------------------------------------------------
    // Parse
    // ------------------------------------------------------------------------
    // Returns 0 with a reason on a frame that is malformed or fails its IPv4
    // checksum or ICRC. Fields read so far stay set in either case.
    function bit unpack(dn_bytes_t frame, output string why);
      int unsigned offset;
      int unsigned ip_offset;
      int unsigned udp_offset;
      int unsigned ip_end;
      int unsigned payload_end;
      bit [15:0]   ethertype;
      bit [15:0]   udp_length;
      bit [31:0]   expected;

      why     = "";
      payload = {};
      icrc_ok = 0;
      if (frame.size() < ETH_BYTES + VLAN_BYTES) begin
        why = "frame shorter than an Ethernet header";
        return 0;
      end

      // Ethernet
      eth_dst      = 48'(get_be(frame, 0, 6));
      eth_src      = 48'(get_be(frame, 6, 6));
      ethertype    = 16'(get_be(frame, 12, 2));
      offset       = ETH_BYTES;
      vlan_present = (ethertype == ETHERTYPE_VLAN);
      if (vlan_present) begin
        {vlan_pcp, vlan_dei, vlan_vid} = 16'(get_be(frame, 14, 2));
        ethertype = 16'(get_be(frame, 16, 2));
        offset    = ETH_BYTES + VLAN_BYTES;
      end
      ip_offset = offset;

      // IP
      if (ethertype == ETHERTYPE_IPV4) begin
        ipv6 = 0;
        if (frame.size() < ip_offset + IPV4_BYTES) begin
          why = "frame shorter than its IPv4 header";
          return 0;
        end
        if (frame[ip_offset] != 8'h45) begin
          why = $sformatf("IPv4 version and length byte %02x", frame[ip_offset]);
          return 0;
        end
        ip_tos              = frame[ip_offset + 1];
        ip_end              = ip_offset + 16'(get_be(frame, ip_offset + 2, 2));
        ipv4_id             = 16'(get_be(frame, ip_offset + 4, 2));
        ipv4_flags_fragment = 16'(get_be(frame, ip_offset + 6, 2));
        ip_ttl              = frame[ip_offset + 8];
        ipv4_checksum_value = 16'(get_be(frame, ip_offset + 10, 2));
        ipv4_src            = 32'(get_be(frame, ip_offset + 12, 4));
        ipv4_dst            = 32'(get_be(frame, ip_offset + 16, 4));
        ipv4_checksum_ok    = (ipv4_checksum(frame, ip_offset) == ipv4_checksum_value);
        if (frame[ip_offset + 9] != IP_PROTOCOL_UDP) begin
          why = $sformatf("IPv4 protocol %0d is not UDP", frame[ip_offset + 9]);
          return 0;
        end
        udp_offset = ip_offset + IPV4_BYTES;
      end else if (ethertype == ETHERTYPE_IPV6) begin
        ipv6 = 1;
        if (frame.size() < ip_offset + IPV6_BYTES) begin
          why = "frame shorter than its IPv6 header";
          return 0;
        end
        if (frame[ip_offset][7:4] != 4'd6) begin
          why = "IPv6 version is not 6";
          return 0;
        end
        ip_tos          = {frame[ip_offset][3:0], frame[ip_offset + 1][7:4]};
        ipv6_flow_label = {frame[ip_offset + 1][3:0], frame[ip_offset + 2], frame[ip_offset + 3]};
        ip_end          = ip_offset + IPV6_BYTES + 16'(get_be(frame, ip_offset + 4, 2));
        ip_ttl          = frame[ip_offset + 7];
        ipv6_src        = 128'(get_be(frame, ip_offset + 8, 16));
        ipv6_dst        = 128'(get_be(frame, ip_offset + 24, 16));
        if (frame[ip_offset + 6] != IP_PROTOCOL_UDP) begin
          why = $sformatf("IPv6 next header %0d is not UDP", frame[ip_offset + 6]);
          return 0;
        end
        udp_offset = ip_offset + IPV6_BYTES;
      end else begin
        why = $sformatf("ethertype %04x is not IP", ethertype);
        return 0;
      end

      // Lengths. Bytes past the IP packet are allowed only as Ethernet padding.
      if (ip_end > frame.size()) begin
        why = $sformatf("IP length runs to byte %0d of a %0d-byte frame", ip_end, frame.size());
        return 0;
      end
      if (ip_end < frame.size() && frame.size() > MIN_FRAME_BYTES) begin
        why = $sformatf("%0d bytes past the IP packet", frame.size() - ip_end);
        return 0;
      end
      if (ip_end < udp_offset + UDP_BYTES + BTH_BYTES + ICRC_BYTES) begin
        why = "IP packet too short for UDP, BTH and ICRC";
        return 0;
      end

      // UDP
      udp_sport    = 16'(get_be(frame, udp_offset, 2));
      udp_dport    = 16'(get_be(frame, udp_offset + 2, 2));
      udp_length   = 16'(get_be(frame, udp_offset + 4, 2));
      udp_checksum = 16'(get_be(frame, udp_offset + 6, 2));
      if (udp_dport != ROCE_UDP_PORT) begin
        why = $sformatf("UDP port %0d is not RoCEv2", udp_dport);
        return 0;
      end
      if (int'(udp_length) != ip_end - udp_offset) begin
        why = $sformatf("UDP length %0d, IP leaves %0d", udp_length, ip_end - udp_offset);
        return 0;
      end

      // BTH
      offset = udp_offset + UDP_BYTES;
      opcode = frame[offset];
      {solicited, migreq, padcount, tver} = frame[offset + 1];
      pkey   = 16'(get_be(frame, offset + 2, 2));
      {fecn, becn, resv6} = frame[offset + 4];
      dqpn   = 24'(get_be(frame, offset + 5, 3));
      {ackreq, resv7} = frame[offset + 8];
      psn    = 24'(get_be(frame, offset + 9, 3));
      offset = offset + BTH_BYTES;
      if (!opcode_known(opcode)) begin
        why = $sformatf("opcode %02x not known", opcode);
        return 0;
      end

      // extended headers
      if (ip_end < offset + ICRC_BYTES + (has_reth(opcode) ? RETH_BYTES : 0) +
                   (has_atomic_eth(opcode) ? ATOMIC_ETH_BYTES : 0) +
                   (has_aeth(opcode) ? AETH_BYTES : 0) +
                   (has_atomic_ack_eth(opcode) ? ATOMIC_ACK_ETH_BYTES : 0) +
                   (has_immdt(opcode) ? IMMDT_BYTES : 0) + padcount) begin
        why = $sformatf("%s too short for its headers", opcode_name(opcode));
        return 0;
      end
      if (has_reth(opcode)) begin
        reth_va     = 64'(get_be(frame, offset, 8));
        reth_rkey   = 32'(get_be(frame, offset + 8, 4));
        reth_dmalen = 32'(get_be(frame, offset + 12, 4));
        offset      = offset + RETH_BYTES;
      end
      if (has_atomic_eth(opcode)) begin
        atomic_va       = 64'(get_be(frame, offset, 8));
        atomic_rkey     = 32'(get_be(frame, offset + 8, 4));
        atomic_swap_add = 64'(get_be(frame, offset + 12, 8));
        atomic_compare  = 64'(get_be(frame, offset + 20, 8));
        offset          = offset + ATOMIC_ETH_BYTES;
      end
      if (has_aeth(opcode)) begin
        aeth_syndrome = frame[offset];
        aeth_msn      = 24'(get_be(frame, offset + 1, 3));
        offset        = offset + AETH_BYTES;
      end
      if (has_atomic_ack_eth(opcode)) begin
        atomic_orig = 64'(get_be(frame, offset, 8));
        offset      = offset + ATOMIC_ACK_ETH_BYTES;
      end
      if (has_immdt(opcode)) begin
        immdt  = 32'(get_be(frame, offset, 4));
        offset = offset + IMMDT_BYTES;
      end

      // payload and ICRC
      payload_end = ip_end - ICRC_BYTES - padcount;
      for (int unsigned i = offset; i < payload_end; i++) begin
        payload.push_back(frame[i]);
      end
      if (!has_payload(opcode) && payload.size() != 0) begin
        why = $sformatf("%s carries %0d payload bytes", opcode_name(opcode), payload.size());
        return 0;
      end
      for (int i = 0; i < 4; i++) begin
        icrc[8*i+:8] = frame[ip_end - ICRC_BYTES + i];
      end
      expected = compute_icrc(frame, ip_offset, ip_end);
      icrc_ok  = (expected == icrc);
      if (!ipv6 && !ipv4_checksum_ok) begin
        why = $sformatf("IPv4 header checksum %04x is wrong", ipv4_checksum_value);
        return 0;
      end
      if (!icrc_ok) begin
        why = $sformatf("ICRC %08x, expected %08x", icrc, expected);
        return 0;
      end
      return 1;
    endfunction

    // ------------------------------------------------------------------------
    // Compare and print
    // ------------------------------------------------------------------------
    local function void note(ref string diff, input string name,
                             input bit [127:0] mine, input bit [127:0] theirs);
      if (mine != theirs) begin
        diff = {diff, $sformatf(" %s %0h/%0h", name, mine, theirs)};
      end
    endfunction

    // Returns 1 when every field that reaches the wire is equal.
    function bit compare(dn_roce_packet other, output string diff);
      diff = "";
      note(diff, "eth_dst", eth_dst, other.eth_dst);
      note(diff, "eth_src", eth_src, other.eth_src);
      note(diff, "vlan", vlan_present, other.vlan_present);
      if (vlan_present) begin
        note(diff, "vlan_tci", {vlan_pcp, vlan_dei, vlan_vid},
             {other.vlan_pcp, other.vlan_dei, other.vlan_vid});
      end
      note(diff, "ipv6", ipv6, other.ipv6);
      note(diff, "ip_tos", ip_tos, other.ip_tos);
      note(diff, "ip_ttl", ip_ttl, other.ip_ttl);
      if (ipv6) begin
        note(diff, "flow_label", ipv6_flow_label, other.ipv6_flow_label);
        note(diff, "ipv6_src", ipv6_src, other.ipv6_src);
        note(diff, "ipv6_dst", ipv6_dst, other.ipv6_dst);
      end else begin
        note(diff, "ipv4_id", ipv4_id, other.ipv4_id);
        note(diff, "ipv4_flags", ipv4_flags_fragment, other.ipv4_flags_fragment);
        note(diff, "ipv4_src", ipv4_src, other.ipv4_src);
        note(diff, "ipv4_dst", ipv4_dst, other.ipv4_dst);
      end
      note(diff, "udp_sport", udp_sport, other.udp_sport);
      note(diff, "udp_dport", udp_dport, other.udp_dport);
      note(diff, "udp_checksum", udp_checksum, other.udp_checksum);
      note(diff, "opcode", opcode, other.opcode);
      note(diff, "bth_flags", {solicited, migreq, tver}, {other.solicited, other.migreq,
                                                          other.tver});
      note(diff, "pkey", pkey, other.pkey);
      note(diff, "fecn_becn", {fecn, becn, resv6}, {other.fecn, other.becn, other.resv6});
      note(diff, "dqpn", dqpn, other.dqpn);
      note(diff, "ackreq", {ackreq, resv7}, {other.ackreq, other.resv7});
      note(diff, "psn", psn, other.psn);
      if (has_reth(opcode)) begin
        note(diff, "reth_va", reth_va, other.reth_va);
        note(diff, "reth_rkey", reth_rkey, other.reth_rkey);
        note(diff, "reth_dmalen", reth_dmalen, other.reth_dmalen);
      end
      if (has_atomic_eth(opcode)) begin
        note(diff, "atomic_va", atomic_va, other.atomic_va);
        note(diff, "atomic_rkey", atomic_rkey, other.atomic_rkey);
        note(diff, "atomic_swap_add", atomic_swap_add, other.atomic_swap_add);
        note(diff, "atomic_compare", atomic_compare, other.atomic_compare);
      end
      if (has_aeth(opcode)) begin
        note(diff, "aeth_syndrome", aeth_syndrome, other.aeth_syndrome);
        note(diff, "aeth_msn", aeth_msn, other.aeth_msn);
      end
      if (has_atomic_ack_eth(opcode)) begin
        note(diff, "atomic_orig", atomic_orig, other.atomic_orig);
      end
      if (has_immdt(opcode)) begin
        note(diff, "immdt", immdt, other.immdt);
      end
      note(diff, "payload_length", payload.size(), other.payload.size());
      if (payload.size() == other.payload.size()) begin
        foreach (payload[i]) begin
          if (payload[i] != other.payload[i]) begin
            diff = {diff, $sformatf(" payload[%0d] %02x/%02x", i, payload[i],
                                    other.payload[i])};
            break;
          end
        end
      end
      return diff == "";
    endfunction

    function string describe();
      return $sformatf("%s%s qp %06x psn %06x%s%s len %0d",
                       opcode_name(opcode), ipv6 ? "/6" : "/4", dqpn, psn,
                       ackreq ? " A" : "", solicited ? " S" : "", payload.size());
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Response rewritten by a peer that answers wrongly
  // --------------------------------------------------------------------------
  // The packet takes the given opcode, and cut bytes are taken off the end
  // of its payload. An atomic acknowledge carries no payload, and a READ
  // response made from one carries its original value as 8 bytes.
  function automatic void rewrite_response(dn_roce_packet packet, bit [7:0] opcode,
                                           int unsigned cut);
    if (opcode == OP_ATOMIC_ACKNOWLEDGE && packet.opcode != OP_ATOMIC_ACKNOWLEDGE) begin
      packet.atomic_orig = 64'h0;
      for (int i = 0; i < 8 && i < packet.payload.size(); i++) begin
        packet.atomic_orig[8*i+:8] = packet.payload[i];
      end
      packet.payload = {};
    end else if (opcode != OP_ATOMIC_ACKNOWLEDGE && packet.opcode == OP_ATOMIC_ACKNOWLEDGE) begin
      packet.payload = {};
      for (int i = 0; i < 8; i++) begin
        packet.payload.push_back(packet.atomic_orig[8*i+:8]);
      end
    end
    packet.opcode = opcode;
    if (cut >= packet.payload.size()) begin
      packet.payload = {};
    end else if (cut != 0) begin
      packet.payload = packet.payload[0:packet.payload.size()-1-cut];
    end
    packet.icrc_override = 1'b0;
  endfunction

endpackage
