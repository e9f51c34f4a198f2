// Receive parser testbench classes

package tb_rx_parse_pkg;
  import yl_pkg::*;

  typedef byte unsigned bytes_t[$];

  localparam int NumSessions = NUM_SESSIONS;
  localparam int MinFrameBytes = 64;
  localparam int FcsBytes = 4;
  localparam int WalkBound = 48;

  // Bytes past the end of the frame read as zero, as the driver presents them
  function automatic bit [7:0] get8(const ref bytes_t b, input int at);
    return (at >= 0 && at < b.size()) ? b[at] : 8'h00;
  endfunction

  function automatic bit [15:0] get16(const ref bytes_t b, input int at);
    return {get8(b, at), get8(b, at + 1)};
  endfunction

  function automatic bit [31:0] get32(const ref bytes_t b, input int at);
    return {get16(b, at), get16(b, at + 2)};
  endfunction

  function automatic void put16(ref bytes_t b, input bit [15:0] value);
    b.push_back(value[15:8]);
    b.push_back(value[7:0]);
  endfunction

  function automatic void put32(ref bytes_t b, input bit [31:0] value);
    put16(b, value[31:16]);
    put16(b, value[15:0]);
  endfunction

  function automatic void put48(ref bytes_t b, input bit [47:0] value);
    put16(b, value[47:32]);
    put32(b, value[31:0]);
  endfunction

  function automatic void set16(ref bytes_t b, input int at, input bit [15:0] value);
    b[at]   = value[15:8];
    b[at+1] = value[7:0];
  endfunction

  // Plain integer sum of big-endian 16-bit words, odd tail padded with zero
  function automatic longint unsigned word_sum(const ref bytes_t b, input int first,
                                               input int count);
    longint unsigned acc = 0;
    for (int i = 0; i < count; i += 2) begin
      acc += {b[first+i], (i + 1 < count) ? b[first+i+1] : 8'h00};
    end
    return acc;
  endfunction

  // Checksum field value that makes the covered sum zero
  function automatic bit [15:0] csum_field(longint unsigned sum);
    longint unsigned folded = sum % 65535;
    return ~16'(folded);
  endfunction

  function automatic bit sum_verifies(longint unsigned sum);
    return (sum % 65535) == 0;
  endfunction

  function automatic int unsigned draw(int unsigned lo, int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // One frame on the parser input, FCS bytes included
  class rx_frame;
    bytes_t data;
    bit     fcs_bad;
    bit     error;
    bit     runt;
    bit     too_long;
    string  kind;
    longint word_cycle[$];
    int     word_room [$];
    int     room;

    function int words();
      return (data.size() + 7) / 8;
    endfunction

    function longint eof_cycle();
      return word_cycle[$];
    endfunction
  endclass

  // Header fields of a generated frame
  class frame_spec;
    bit     [47:0] dst_mac;
    bit     [47:0] src_mac;
    bit            vlan;
    bit     [15:0] tci;
    bit     [15:0] etype             = ETHERTYPE_IPV4;
    bit     [ 3:0] version           = 4;
    bit     [ 3:0] ihl               = 5;
    bit     [15:0] frag_field        = 16'h4000;
    bit     [ 7:0] proto             = IP_PROTO_TCP;
    bit     [31:0] src_ip;
    bit     [31:0] dst_ip;
    bit     [15:0] src_port;
    bit     [15:0] dst_port;
    bit     [31:0] seq;
    bit     [31:0] ack;
    bit     [ 7:0] flags             = 8'h10;
    bit     [15:0] wnd;
    bytes_t        ip_opts;
    bytes_t        tcp_opts;
    bytes_t        payload;
    int            total_len_adjust;
    bit            do_override;
    bit     [ 3:0] do_value;
    bit            bad_ip_csum;
    bit            bad_tcp_csum;
    int            cut_to            = -1;
  endclass

  // Expected outcome of one frame, apart from the option walker being busy
  class frame_expect;
    int        drop          = -1;
    bit        go;
    bit        needs_walk;
    bit        hint;
    int        hint_session;
    int        ports_word;
    int        decide_word;
    bit        truncated;
    int        hdr_word;
    bit        cut_empty;
    rx_event_t evt;
    bytes_t    pay;
    int        pay_end_word;
    bit        spill;
  endclass

  class frame_gen;
    bit [47:0] local_mac;
    sess_cfg_t sess[NumSessions];
    bit [NumSessions-1:0] match_en;
    string mode;

    function new(string mode);
      this.mode = mode;
      local_mac = {$urandom, $urandom} & 48'hFEFF_FFFF_FFFF;
      for (int s = 0; s < NumSessions; s++) begin
        sess[s]             = '0;
        sess[s].local_ip    = (s % 4 == 0) ? 32'h0A00_0001 : {$urandom} | 32'h0100_0000;
        sess[s].remote_ip   = $urandom;
        sess[s].local_port  = 16'(draw(1024, 65535));
        sess[s].remote_port = 16'(draw(1, 65535));
        match_en[s]         = chance(85);
      end

      // Two duplicated tuples, the lower session must win
      sess[30]    = sess[3];
      sess[25]    = sess[12];
      match_en[3] = 1'b1;
    endfunction

    function bytes_t random_bytes(int count);
      bytes_t b;
      for (int i = 0; i < count; i++) b.push_back(8'($urandom));
      return b;
    endfunction

    function int payload_len();
      if (mode == "minsize") return chance(80) ? 0 : draw(0, 6);
      if (mode == "large") return chance(30) ? draw(1000, 1460) : draw(0, 1460);
      if (chance(30)) return 0;
      if (chance(70)) return draw(1, 80);
      return draw(81, chance(10) ? 1460 : 400);
    endfunction

    // Random SYN options: MSS, window scale, NOP, EOL, unknown and broken entries
    function bytes_t syn_options();
      bytes_t b;
      int target;
      // Longest walk: a full option area of NOPs, or NOPs ahead of a window scale
      if (chance(8)) begin
        for (int i = 0; i < 40; i++) b.push_back(1);
        if (chance(50)) begin
          b[36] = 3;
          b[37] = 3;
          b[38] = 8'(draw(0, 15));
        end
        return b;
      end
      target = 4 * draw(1, 10);
      while (b.size() < target) begin
        int room = target - b.size();
        int pick = draw(0, 99);
        if (pick < 20 && room >= 4) begin
          b.push_back(2);
          b.push_back(4);
          put16(b, 16'(draw(0, 65535)));
        end else if (pick < 40 && room >= 3) begin
          b.push_back(3);
          b.push_back(3);
          b.push_back(8'(draw(0, 20)));
        end else if (pick < 65) begin
          b.push_back(1);
        end else if (pick < 70) begin
          b.push_back(0);
        end else if (pick < 75 && room >= 2) begin
          b.push_back(4);
          b.push_back(2);
        end else if (pick < 80 && room >= 10) begin
          b.push_back(8);
          b.push_back(10);
          put32(b, $urandom);
          put32(b, $urandom);
        end else if (pick < 90 && room >= 2) begin
          int size = draw(2, room);
          b.push_back(8'(draw(5, 253)));
          b.push_back(8'(size));
          for (int i = 2; i < size; i++) b.push_back(8'($urandom));
        end else if (pick < 95 && room >= 2) begin
          b.push_back(8'(draw(2, 40)));
          b.push_back(8'(chance(50) ? draw(0, 1) : draw(room + 1, 255)));
        end else begin
          b.push_back(8'($urandom));
        end
      end
      while (b.size() > target) void'(b.pop_back());
      return b;
    endfunction

    function frame_spec good_spec(int session);
      frame_spec f = new();
      f.dst_mac = local_mac;
      f.src_mac = {$urandom, $urandom};
      f.vlan = chance(30);
      f.tci = 16'($urandom);
      f.ihl = chance(80) ? 5 : 4'(draw(6, 15));
      f.ip_opts = random_bytes(4 * (f.ihl - 5));
      f.src_ip = sess[session].remote_ip;
      f.dst_ip = sess[session].local_ip;
      f.src_port = sess[session].remote_port;
      f.dst_port = sess[session].local_port;
      f.seq = $urandom;
      f.ack = $urandom;
      f.wnd = 16'($urandom);
      f.flags = 8'h10 | (chance(30) ? 8'h08 : 8'h00) | (chance(5) ? 8'h01 : 8'h00) |
          (chance(3) ? 8'h04 : 8'h00);
      if (chance(15)) f.tcp_opts = random_bytes(4 * draw(1, 10));
      f.payload = random_bytes(payload_len());
      if (mode == "minsize" && f.ihl > 5 && chance(70)) begin
        f.ihl     = 5;
        f.ip_opts = {};
      end
      return f;
    endfunction

    function void make_syn(frame_spec f);
      f.flags    = chance(90) ? 8'h12 : 8'h02;
      f.tcp_opts = chance(90) ? syn_options() : bytes_t'{};
      if (chance(80)) f.payload = {};
    endfunction

    function int pick_session();
      int s;
      for (int tries = 0; tries < 8; tries++) begin
        s = draw(0, NumSessions - 1);
        if (match_en[s]) return s;
      end
      return s;
    endfunction

    // Build the wire bytes from a spec
    function rx_frame build(frame_spec f, string kind);
      rx_frame fr = new();
      bytes_t b;
      bytes_t seg;
      int l2;
      int ip_hdr;
      int total_len;
      int tcp_len;
      int data_offset;
      longint unsigned sum;
      bit [15:0] csum;

      put48(b, f.dst_mac);
      put48(b, f.src_mac);
      if (f.vlan) begin
        put16(b, ETHERTYPE_VLAN);
        put16(b, f.tci);
      end
      put16(b, f.etype);
      l2          = b.size();

      data_offset = f.do_override ? f.do_value : 4'(5 + f.tcp_opts.size() / 4);
      ip_hdr      = 20 + f.ip_opts.size();
      tcp_len     = 20 + f.tcp_opts.size() + f.payload.size();
      total_len   = ip_hdr + tcp_len + f.total_len_adjust;

      b.push_back({f.version, f.ihl});
      b.push_back(8'($urandom));
      put16(b, 16'(total_len));
      put16(b, 16'($urandom));
      put16(b, f.frag_field);
      b.push_back(8'(draw(1, 255)));
      b.push_back(f.proto);
      put16(b, 16'h0000);
      put32(b, f.src_ip);
      put32(b, f.dst_ip);
      foreach (f.ip_opts[i]) b.push_back(f.ip_opts[i]);
      csum = csum_field(word_sum(b, l2, ip_hdr));
      if (f.bad_ip_csum) csum ^= 16'(draw(1, 65535));
      set16(b, l2 + 10, csum);

      put16(seg, f.src_port);
      put16(seg, f.dst_port);
      put32(seg, f.seq);
      put32(seg, f.ack);
      seg.push_back({data_offset[3:0], 4'h0});
      seg.push_back(f.flags);
      put16(seg, f.wnd);
      put16(seg, 16'h0000);
      put16(seg, 16'h0000);
      foreach (f.tcp_opts[i]) seg.push_back(f.tcp_opts[i]);
      foreach (f.payload[i]) seg.push_back(f.payload[i]);
      sum = word_sum(seg, 0, seg.size()) + f.src_ip[31:16] + f.src_ip[15:0] + f.dst_ip[31:16] +
          f.dst_ip[15:0] + 6 + 16'(tcp_len);
      csum = csum_field(sum);
      if (f.bad_tcp_csum) csum ^= 16'(draw(1, 65535));
      set16(seg, 16, csum);
      foreach (seg[i]) b.push_back(seg[i]);

      while (b.size() < MinFrameBytes - FcsBytes) b.push_back(chance(50) ? 8'h00 : 8'($urandom));
      if (f.cut_to >= 0 && f.cut_to < b.size()) begin
        while (b.size() > f.cut_to) void'(b.pop_back());
      end
      for (int i = 0; i < FcsBytes; i++) b.push_back(8'($urandom));

      fr.data = b;
      fr.kind = kind;
      fr.runt = b.size() < MinFrameBytes;
      return fr;
    endfunction

    // Draw the next frame for the test mode
    function rx_frame next();
      frame_spec f;
      string kind;
      int pick;
      rx_frame fr;

      f    = good_spec(pick_session());
      kind = "good";
      pick = draw(0, 99);
      if (mode == "good" || mode == "large") begin
        if (pick < 10) begin
          make_syn(f);
          kind = "syn";
        end
      end else if (mode == "minsize") begin
        f.vlan = chance(20);
        if (pick < 10) begin
          make_syn(f);
          kind = "syn";
        end else if (pick < 20) begin
          f.dst_port ^= 16'h0001;
          kind = "no_match";
        end else if (pick < 25) begin
          f.bad_tcp_csum = 1;
          kind = "tcp_csum";
        end
      end else if (mode == "syn") begin
        if (pick < 60) begin
          make_syn(f);
          kind = "syn";
        end
      end else begin
        int err_weight = (mode == "errors") ? 75 : 35;
        if (pick < 12) begin
          make_syn(f);
          kind = "syn";
        end else if (pick < 12 + err_weight) begin
          int what = draw(0, 22);
          kind = "bad";
          unique case (what)
            0: begin
              f.dst_mac ^= 48'h1 << draw(0, 47);
              kind = "mac";
            end
            1: begin
              f.etype = chance(50) ? 16'h0806 : 16'h86DD;
              kind = "not_ipv4";
            end
            2: begin
              f.version = chance(50) ? 6 : 4'($urandom);
              kind = "version";
            end
            3: begin
              f.ihl = 4'(draw(0, 4));
              kind  = "ihl";
            end
            4: begin
              f.bad_ip_csum = 1;
              kind = "ip_csum";
            end
            5: begin
              f.frag_field = chance(50) ? 16'h2000 : 16'(draw(1, 8191));
              kind = "fragment";
            end
            6: begin
              f.proto = chance(50) ? 8'd17 : 8'd1;
              kind = "not_tcp";
            end
            7: begin
              f.total_len_adjust = -draw(1, 20 + f.tcp_opts.size() + f.payload.size());
              kind = "short_len";
            end
            8: begin
              f.total_len_adjust = draw(1, 300);
              kind = "long_len";
            end
            9: begin
              f.do_override = 1;
              f.do_value = 4'(draw(0, 4));
              kind = "do_small";
            end
            10: begin
              f.do_override = 1;
              f.do_value = 4'(draw(5 + f.tcp_opts.size() / 4, 15));
              kind = "do_large";
            end
            11: begin
              f.src_ip ^= 32'h1 << draw(0, 31);
              kind = "no_match";
            end
            12: begin
              f.src_port = 16'($urandom);
              kind = "no_match";
            end
            13: begin
              f.bad_tcp_csum = 1;
              kind = "tcp_csum";
            end
            14: begin
              f.bad_tcp_csum = 1;
              make_syn(f);
              kind = "syn_tcp_csum";
            end
            15: begin
              f.cut_to = draw(20, 60 + f.payload.size());
              kind = "cut";
            end
            16: begin
              f.payload = random_bytes(draw(20, 200));
              f.cut_to = draw(60, 60 + f.payload.size());
              kind = "cut_error";
            end
            17: begin
              f.dst_ip = $urandom;
              kind = "no_match";
            end
            18: begin
              f.vlan = 1;
              f.etype = 16'h8100;
              kind = "double_tag";
            end
            19: begin
              f.payload = random_bytes(draw(1, 3));
              kind = "tiny_payload";
            end
            20: begin
              f.bad_ip_csum = 1;
              f.proto = 8'd17;
              kind = "ip_csum_udp";
            end
            21: begin
              f.bad_ip_csum = 1;
              f.dst_port = 16'($urandom);
              kind = "ip_csum_no_match";
            end
            default: begin
              f.ihl = 4'(draw(6, 15));
              f.ip_opts = random_bytes(4 * (f.ihl - 5));
              kind = "ip_opts";
            end
          endcase
        end
      end

      fr = build(f, kind);
      if (kind == "cut_error") fr.error = 1;
      if (mode == "errors" || mode == "mix") begin
        if (chance(3)) fr.fcs_bad = 1;
        if (chance(2)) fr.error = 1;
        if (chance(1)) fr.too_long = 1;
      end
      return fr;
    endfunction
  endclass

  // Reference parse written from the unit specification
  class ref_model;
    bit [47:0] local_mac;
    sess_cfg_t sess[NumSessions];
    bit [NumSessions-1:0] match_en;

    function frame_expect predict(rx_frame fr);
      frame_expect e = new();
      bytes_t b = fr.data;
      int n = b.size();
      int eof_word = (n - 1) / 8;
      bit mac_ok;
      bit is_tagged;
      int l2;
      bit [15:0] etype;
      bit [3:0] version;
      bit [3:0] ihl;
      int total_len;
      bit frag;
      bit [7:0] proto;
      bit [31:0] src_ip;
      bit [31:0] dst_ip;
      int t;
      int pend;
      bit ip_len_ok;
      int tcp_len;
      bit tcp_len_ok;
      bit qualify;
      int hit_session;
      bit hit;
      bit decided;
      int data_offset;
      bit do_ok;
      bit ip_ok;
      bit tcp_csum_ok;
      bit fits;
      bit has_pay;
      int p;
      int pay_end;
      longint unsigned sum;

      mac_ok = n >= 6 && {b[0], b[1], b[2], b[3], b[4], b[5]} == local_mac;
      is_tagged = get16(b, 12) == ETHERTYPE_VLAN;
      l2 = is_tagged ? 18 : 14;
      etype = get16(b, l2 - 2);
      version = get8(b, l2) >> 4;
      ihl = get8(b, l2) & 4'hF;
      total_len = get16(b, l2 + 2);
      frag = (get16(b, l2 + 6) & 16'h3FFF) != 0;
      proto = get8(b, l2 + 9);
      src_ip = get32(b, l2 + 12);
      dst_ip = get32(b, l2 + 16);
      t = l2 + 4 * ihl;
      pend = l2 + total_len;
      ip_len_ok = total_len >= 4 * ihl;
      tcp_len = total_len - 4 * ihl;
      tcp_len_ok = ip_len_ok && tcp_len >= 20;
      e.truncated = pend + FcsBytes > n;
      qualify   = mac_ok && etype == ETHERTYPE_IPV4 && version == 4 && ihl >= 5 && !frag
                  && proto == IP_PROTO_TCP;

      hit = 0;
      hit_session = 0;
      for (int s = NumSessions - 1; s >= 0; s--) begin
        if (match_en[s] && sess[s].local_ip == dst_ip && sess[s].remote_ip == src_ip
            && sess[s].local_port == get16(
                b, t + 2
            ) && sess[s].remote_port == get16(
                b, t
            )) begin
          hit = 1;
          hit_session = s;
        end
      end

      e.ports_word   = (t + 3) / 8;
      e.hint         = qualify && hit && e.ports_word <= eof_word;
      e.hint_session = hit_session;
      e.decide_word  = (t + 12) / 8 + 1;
      decided        = e.decide_word <= eof_word;
      data_offset    = get8(b, t + 12) >> 4;
      do_ok          = data_offset >= 5 && 4 * data_offset <= tcp_len;
      e.go           = qualify && ip_len_ok && tcp_len_ok && do_ok && hit && decided;
      e.needs_walk   = e.go && get8(b, t + 13) & 8'h02 && data_offset > 5;

      ip_ok          = (t <= n) && sum_verifies(word_sum(b, l2, 4 * ihl));
      tcp_csum_ok    = 0;
      if (!e.truncated && tcp_len_ok) begin
        sum = word_sum(b, t, tcp_len) + src_ip[31:16] + src_ip[15:0] + dst_ip[31:16] +
            dst_ip[15:0] + 6 + tcp_len;
        tcp_csum_ok = sum_verifies(sum);
      end

      // Drop reason, before the walker is considered
      if (fr.error) e.drop = RXDROP_ERROR;
      else if (fr.runt) e.drop = RXDROP_RUNT;
      else if (fr.too_long) e.drop = RXDROP_LONG;
      else if (fr.fcs_bad) e.drop = RXDROP_FCS;
      else if (n <= 8) e.drop = RXDROP_MALFORM;
      else if (!mac_ok) e.drop = RXDROP_MAC;
      else if (etype != ETHERTYPE_IPV4 || version != 4) e.drop = RXDROP_NOT_IPV4;
      else if (ihl < 5 || !ip_len_ok || e.truncated) e.drop = RXDROP_MALFORM;
      else if (frag) e.drop = RXDROP_FRAGMENT;
      else if (proto != IP_PROTO_TCP) e.drop = RXDROP_NOT_TCP;
      else if (!tcp_len_ok || !decided || !do_ok) e.drop = RXDROP_MALFORM;
      else if (!ip_ok) e.drop = RXDROP_IP_CSUM;
      else if (!hit) e.drop = RXDROP_NO_MATCH;
      else if (!tcp_csum_ok) e.drop = RXDROP_TCP_CSUM;
      else e.drop = -1;

      if (!e.go) return e;

      // Egress room as it stood in the cycle before the data offset word
      e.hdr_word = (t + 15) / 8;
      begin
        int do_word = (t + 12) / 8;
        int payload_len = tcp_len - 4 * data_offset;
        fits = payload_len <= fr.word_room[do_word-1];
        has_pay = fits && payload_len != 0;
      end

      // Event fields
      p       = t + 4 * data_offset;
      pay_end = (pend < n) ? pend : n;
      if (has_pay) begin
        for (int i = p; i < pay_end; i++) e.pay.push_back(b[i]);
      end
      if (e.pay.size() > 0) begin
        int last_byte = pay_end - 1;
        int s6 = p % 8;
        e.pay_end_word = last_byte / 8;
        e.spill = (last_byte % 8) >= s6 && p < 8 * e.pay_end_word + s6;
      end else if (has_pay) begin
        // Cut ahead of its payload, one placeholder byte in the cycle after eof
        e.cut_empty = 1;
        e.pay.push_back(8'h00);
        e.pay_end_word = eof_word;
        e.spill = 0;
      end

      e.evt             = '0;
      e.evt.session     = session_t'(hit_session);
      e.evt.frame_ok    = !(fr.fcs_bad || fr.error || fr.runt || fr.too_long);
      e.evt.ip_ok       = ip_ok;
      e.evt.tcp_ok      = tcp_csum_ok && !e.truncated;
      e.evt.egress_ok   = fits;
      e.evt.has_payload = has_pay;
      e.evt.flags       = get8(b, t + 13);
      e.evt.seq         = get32(b, t + 4);
      e.evt.ack         = get32(b, t + 8);
      e.evt.wnd         = get16(b, t + 14);
      e.evt.payload_len = len_t'(tcp_len - 4 * data_offset);

      if (e.needs_walk && !e.truncated) begin
        int pos = 0;
        int len = 4 * data_offset - 20;
        while (pos < len) begin
          bit [7:0] kind = b[t+20+pos];
          bit [7:0] size;
          if (kind == 0) break;
          if (kind == 1) begin
            pos++;
            continue;
          end
          if (len - pos < 2) break;
          size = b[t+21+pos];
          if (size < 2 || size > len - pos) break;
          if (kind == 2 && size == 4) begin
            e.evt.mss_valid = 1;
            e.evt.mss = {b[t+22+pos], b[t+23+pos]};
          end
          if (kind == 3 && size == 3) begin
            e.evt.wscale_valid = 1;
            e.evt.wscale = (b[t+22+pos] > 14) ? 4'd14 : b[t+22+pos][3:0];
          end
          pos += size;
        end
      end
      return e;
    endfunction
  endclass

  typedef struct {
    longint cycle;
    rx_event_t evt;
  } seen_evt_t;

  typedef struct {
    longint  cycle;
    rx_pay_t pay;
  } seen_pay_t;

  typedef struct {
    longint   cycle;
    rx_hint_t hint;
  } seen_hint_t;

  typedef struct {
    longint cycle;
    len_t   len;
  } seen_resv_t;

  typedef struct {
    longint cycle;
    logic [NUM_RX_DROPS-1:0] drop;
  } seen_drop_t;

  // Drives rx_word_t exactly as the MAC presents it
  class rx_driver;
    virtual tb_rx_parse_if vif;
    int max_gap;

    function new(virtual tb_rx_parse_if vif, int max_gap);
      this.vif = vif;
      this.max_gap = max_gap;
    endfunction

    // Egress room, mostly a whole segment and sometimes short
    function int draw_room();
      if (chance(75)) return 2048;
      return chance(50) ? draw(0, 120) : draw(0, 1600);
    endfunction

    task idle(int cycles);
      repeat (cycles) begin
        vif.rx_valid <= 1'b0;
        vif.rx_word  <= '0;
        vif.egr_room <= len_t'(draw_room());
        @(negedge vif.clk);
      end
    endtask

    task send(rx_frame fr, int gap);
      idle(gap);
      fr.room = draw_room();
      for (int w = 0; w < fr.words(); w++) begin
        rx_word_t word = '0;
        int room = chance(90) ? fr.room : draw_room();
        word.sof = (w == 0);
        word.eof = (w == fr.words() - 1);
        for (int i = 0; i < 8; i++) begin
          if (8 * w + i < fr.data.size()) begin
            word.data[8*i+:8] = fr.data[8*w+i];
            word.keep[i] = 1'b1;
          end
        end
        if (word.eof) begin
          word.fcs_bad  = fr.fcs_bad;
          word.error    = fr.error;
          word.runt     = fr.runt;
          word.too_long = fr.too_long;
        end
        vif.rx_valid <= 1'b1;
        vif.rx_word  <= word;
        vif.egr_room <= len_t'(room);
        fr.word_cycle.push_back(vif.cycle);
        fr.word_room.push_back(room);
        @(negedge vif.clk);
      end
      vif.rx_valid <= 1'b0;
      vif.rx_word  <= '0;
    endtask
  endclass

  // Samples every output in the middle of each cycle
  class rx_monitor;
    virtual tb_rx_parse_if vif;
    seen_evt_t             evts         [$];
    seen_evt_t             hdrs         [$];
    seen_resv_t            resvs        [$];
    seen_pay_t             pays         [$];
    seen_hint_t            hints        [$];
    seen_drop_t            drops        [$];
    longint                frames       [$];
    int                    reset_errors;

    function new(virtual tb_rx_parse_if vif);
      this.vif = vif;
    endfunction

    function void clear();
      evts.delete();
      hdrs.delete();
      resvs.delete();
      pays.delete();
      hints.delete();
      drops.delete();
      frames.delete();
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        if (!vif.rst_n) begin
          if (vif.rx_evt_valid || vif.pay_valid || vif.rx_hint.valid || vif.rx_frame
              || vif.rx_drop != '0 || vif.rx_hdr_valid || vif.egr_resv_valid) begin
            reset_errors++;
          end
        end else begin
          if (vif.rx_evt_valid) evts.push_back('{vif.cycle, vif.rx_evt});
          if (vif.rx_hdr_valid) hdrs.push_back('{vif.cycle, vif.rx_hdr});
          if (vif.egr_resv_valid) resvs.push_back('{vif.cycle, vif.egr_resv_len});
          if (vif.pay_valid) pays.push_back('{vif.cycle, vif.pay});
          if (vif.rx_hint.valid) hints.push_back('{vif.cycle, vif.rx_hint});
          if (vif.rx_frame) frames.push_back(vif.cycle);
          if (vif.rx_drop != '0) drops.push_back('{vif.cycle, vif.rx_drop});
        end
      end
    endtask
  endclass

  // Compares the observed outputs with the model, frame by frame in arrival order
  class scoreboard;
    ref_model model;
    int errors;
    int checked_frames;
    int events;
    int beats;
    int lost_syns;
    int spills;
    int walked;
    longint max_syn_delay;
    int repeats;
    int with_payload;
    int headers;
    int early_headers;
    int refused;
    int cut_empty;
    int drop_count[NUM_RX_DROPS];

    function new(ref_model model);
      this.model = model;
    endfunction

    function void fail(string msg);
      errors++;
      if (errors <= 20) $display("MISMATCH: %s", msg);
    endfunction

    function string evt_text(rx_event_t ev);
      return $sformatf(
          {
            "s%0d ok=%b%b%b%b pay=%b fl=%02h seq=%08h ack=%08h wnd=%04h len=%0d ",
            "mss=%b/%0d ws=%b/%0d"
          },
          ev.session,
          ev.frame_ok,
          ev.ip_ok,
          ev.tcp_ok,
          ev.egress_ok,
          ev.has_payload,
          ev.flags,
          ev.seq,
          ev.ack,
          ev.wnd,
          ev.payload_len,
          ev.mss_valid,
          ev.mss,
          ev.wscale_valid,
          ev.wscale
      );
    endfunction

    function void compare_event(int idx, rx_frame fr, frame_expect e, rx_event_t got);
      rx_event_t want = e.evt;
      bit bad;
      bad = got.session != want.session || got.frame_ok != want.frame_ok
         || got.tcp_ok != want.tcp_ok || got.egress_ok != want.egress_ok
         || got.has_payload != want.has_payload || got.payload_len != want.payload_len;
      if (!e.truncated) begin
        bad |= got.ip_ok != want.ip_ok || got.flags != want.flags || got.seq != want.seq
             || got.ack != want.ack || got.wnd != want.wnd
             || got.mss_valid != want.mss_valid || got.wscale_valid != want.wscale_valid
             || (want.mss_valid && got.mss != want.mss)
             || (want.wscale_valid && got.wscale != want.wscale);
      end
      if (bad) begin
        fail($sformatf(
             "frame %0d (%s) event\n    got  %s\n    want %s",
             idx,
             fr.kind,
             evt_text(
                 got
             ),
             evt_text(
                 want
             )
             ));
      end
    endfunction

    // Headers alternate with events, each one cycle or more ahead, with the same fields
    function void check_headers(rx_monitor mon);
      if (mon.hdrs.size() != mon.evts.size()) begin
        fail($sformatf("%0d headers for %0d events", mon.hdrs.size(), mon.evts.size()));
      end
      foreach (mon.evts[i]) begin
        rx_event_t h;
        rx_event_t ev;
        if (i >= mon.hdrs.size()) break;
        h  = mon.hdrs[i].evt;
        ev = mon.evts[i].evt;
        headers++;
        if (mon.hdrs[i].cycle >= mon.evts[i].cycle) begin
          fail($sformatf(
               "header %0d in cycle %0d, its event in %0d", i, mon.hdrs[i].cycle, mon.evts[i].cycle
               ));
        end
        if (i > 0 && mon.hdrs[i].cycle <= mon.evts[i-1].cycle) begin
          fail($sformatf(
               "header %0d in cycle %0d, the event ahead in %0d",
               i,
               mon.hdrs[i].cycle,
               mon.evts[i-1].cycle
               ));
        end
        h.frame_ok = ev.frame_ok;
        h.ip_ok    = ev.ip_ok;
        h.tcp_ok   = ev.tcp_ok;
        if (h != ev) begin
          fail($sformatf(
               "header %0d differs from its event\n    hdr %s\n    evt %s",
               i,
               evt_text(
                   h
               ),
               evt_text(
                   ev
               )
               ));
        end
      end
    endfunction

    // Check a finished phase, frames whose outputs have all drained
    function void check(rx_frame frames[$], rx_monitor mon);
      int ei = 0;
      int pi = 0;
      int di = 0;
      longint prev_evt = -1;
      longint claimer_evt = -1;
      int hint_at[longint];
      bit hint_used[longint];
      int evt_at[longint];
      int hp = 0;
      bit own_hint_last;

      int ri = 0;

      check_headers(mon);
      foreach (mon.hints[i]) hint_at[mon.hints[i].cycle] = mon.hints[i].hint.session;
      foreach (mon.evts[i]) evt_at[mon.evts[i].cycle] = mon.evts[i].evt.session;

      // Every event follows a hint for its own session
      begin
        int h = -1;
        foreach (mon.evts[i]) begin
          while (h + 1 < mon.hints.size() && mon.hints[h+1].cycle < mon.evts[i].cycle) h++;
          if (h < 0 || mon.hints[h].hint.session != mon.evts[i].evt.session) begin
            fail($sformatf(
                 "event in cycle %0d for s%0d without its hint ahead",
                 mon.evts[i].cycle,
                 mon.evts[i].evt.session
                 ));
          end
        end
      end

      if (mon.frames.size() != frames.size()) begin
        fail($sformatf("%0d frame pulses for %0d frames", mon.frames.size(), frames.size()));
      end

      foreach (frames[k]) begin
        rx_frame fr = frames[k];
        frame_expect e = model.predict(fr);
        longint eof = fr.eof_cycle();
        bit lost = 0;
        int drop = e.drop;

        checked_frames++;
        if (k < mon.frames.size() && mon.frames[k] != eof + 1) begin
          fail($sformatf("frame %0d pulse in cycle %0d, eof in %0d", k, mon.frames[k], eof));
        end

        // Option walker occupancy, from when the claiming event left
        if (e.needs_walk) begin
          longint decide_cycle = fr.word_cycle[e.decide_word];
          if (claimer_evt >= 0 && claimer_evt > decide_cycle) begin
            lost = 1;
            lost_syns++;
            if (drop < 0 || drop == RXDROP_TCP_CSUM) drop = RXDROP_MALFORM;
          end
        end

        // Drop bit
        if (drop >= 0) begin
          drop_count[drop]++;
          if (di >= mon.drops.size() || mon.drops[di].cycle != eof + 1
              || mon.drops[di].drop != (NUM_RX_DROPS'(1) << drop)) begin
            fail($sformatf(
                 "frame %0d (%s) expected drop %0d in cycle %0d, got %0h in %0d",
                 k,
                 fr.kind,
                 drop,
                 eof + 1,
                 (di < mon.drops.size()) ? mon.drops[di].drop : 0,
                 (di < mon.drops.size()) ? mon.drops[di].cycle : -1
                 ));
          end else begin
            di++;
          end
        end else if (di < mon.drops.size() && mon.drops[di].cycle == eof + 1) begin
          fail($sformatf("frame %0d (%s) unexpected drop %0h", k, fr.kind, mon.drops[di].drop));
          di++;
        end

        // Hint, a repeated hint of a queued event may take its slot
        if (e.hint) begin
          longint at = fr.word_cycle[e.ports_word] + 2;
          if (hint_at.exists(at) && hint_at[at] == e.hint_session) begin
            hint_used[at] = 1'b1;
          end else if (!(hint_at.exists(
                  at
              ) && evt_at.exists(
                  at + 1
              ) && evt_at[at+1] == hint_at[at])) begin
            fail($sformatf(
                 "frame %0d (%s) hint for s%0d in cycle %0d missing", k, fr.kind, e.hint_session, at
                 ));
          end
        end

        if (!e.go || lost) continue;

        // Event and its timing, exactly eof + 1 unless it queued or lost its hint slot
        while (hp + 1 < mon.hints.size() && mon.hints[hp+1].cycle <= eof) hp++;
        own_hint_last = e.hint && hp < mon.hints.size() && mon.hints[hp].cycle <= eof
                     && mon.hints[hp].cycle == fr.word_cycle[e.ports_word] + 2
                     && mon.hints[hp].hint.session == e.evt.session;
        if (ei >= mon.evts.size()) begin
          fail($sformatf("frame %0d (%s) event missing", k, fr.kind));
          continue;
        end
        compare_event(k, fr, e, mon.evts[ei].evt);
        begin
          longint got = mon.evts[ei].cycle;
          longint earliest = (eof + 1 > prev_evt + 2) ? eof + 1 : prev_evt + 2;
          longint latest = (eof + 2 > prev_evt + 3) ? eof + 2 : prev_evt + 3;
          longint hdr_cycle = fr.word_cycle[e.hdr_word];
          bit direct = !e.needs_walk && prev_evt < eof && own_hint_last
                    && e.hdr_word < fr.words() - 1;
          if (direct) earliest = eof + 1;
          if (e.needs_walk) begin
            longint decide_cycle = fr.word_cycle[e.decide_word];
            longint bound = ((decide_cycle + WalkBound > earliest) ? decide_cycle + WalkBound
                                                                   : earliest) + 2;
            walked++;
            if (got < earliest || got > bound) begin
              fail($sformatf(
                   "frame %0d SYN event in cycle %0d, allowed %0d to %0d", k, got, earliest, bound
                   ));
            end
            claimer_evt = got;
            if (got - eof > max_syn_delay) max_syn_delay = got - eof;
          end else if (got < earliest || got > latest || (direct && got != earliest)) begin
            fail($sformatf(
                 "frame %0d (%s) event in cycle %0d, expected %0d to %0d (eof %0d)",
                 k,
                 fr.kind,
                 got,
                 earliest,
                 direct ? earliest : latest,
                 eof
                 ));
          end

          // A direct header comes in the cycle after the word with TCP header byte 15
          if (direct && ei < mon.hdrs.size()) begin
            longint want = ((hdr_cycle > prev_evt) ? hdr_cycle : prev_evt) + 1;
            if (mon.hdrs[ei].cycle != want) begin
              fail($sformatf(
                   "frame %0d header in cycle %0d, expected %0d", k, mon.hdrs[ei].cycle, want));
            end
            early_headers++;
          end
          prev_evt = got;
        end

        // Egress reservation, in the cycle after the decision
        if (!e.evt.egress_ok) refused++;
        if (e.evt.has_payload) begin
          longint want = fr.word_cycle[e.decide_word] + 1;
          if (ri >= mon.resvs.size() || mon.resvs[ri].cycle != want
              || mon.resvs[ri].len != e.evt.payload_len) begin
            fail($sformatf(
                 "frame %0d reservation of %0d bytes in cycle %0d missing",
                 k,
                 e.evt.payload_len,
                 want
                 ));
          end else begin
            ri++;
          end
        end
        ei++;
        events++;

        // Payload beats
        if (e.pay.size() > 0) with_payload++;
        for (int off = 0; off < e.pay.size(); off += 8) begin
          rx_pay_t beat;
          int count = (e.pay.size() - off > 8) ? 8 : e.pay.size() - off;
          bit last = off + 8 >= e.pay.size();
          if (pi >= mon.pays.size()) begin
            fail($sformatf("frame %0d payload beat %0d missing", k, off / 8));
            break;
          end
          beat = mon.pays[pi].pay;
          if (beat.first != (off == 0) || beat.last != last || beat.keep != 8'((1 << count) - 1)
              || beat.session != e.evt.session) begin
            fail($sformatf(
                 "frame %0d beat %0d flags first=%b last=%b keep=%02h s%0d",
                 k,
                 off / 8,
                 beat.first,
                 beat.last,
                 beat.keep,
                 beat.session
                 ));
          end
          if (e.cut_empty) cut_empty++;
          for (int i = 0; i < count && !e.cut_empty; i++) begin
            if (beat.data[8*i+:8] != e.pay[off+i]) begin
              fail($sformatf(
                   "frame %0d byte %0d got %02h want %02h",
                   k,
                   off + i,
                   beat.data[8*i+:8],
                   e.pay[off+i]
                   ));
              break;
            end
          end
          if (last) begin
            longint want = fr.word_cycle[e.pay_end_word] + 1 + e.spill;
            if (want > eof + 1) spills++;
            if (mon.pays[pi].cycle != want) begin
              fail($sformatf(
                   "frame %0d last beat in cycle %0d, expected %0d", k, mon.pays[pi].cycle, want));
            end
          end
          pi++;
          beats++;
        end
      end

      if (ei != mon.evts.size()) fail($sformatf("%0d extra events", mon.evts.size() - ei));
      if (ri != mon.resvs.size()) fail($sformatf("%0d extra reservations", mon.resvs.size() - ri));
      if (pi != mon.pays.size()) fail($sformatf("%0d extra payload beats", mon.pays.size() - pi));
      foreach (mon.hints[i]) begin
        longint at = mon.hints[i].cycle;
        if (hint_used.exists(at)) continue;
        if (evt_at.exists(at + 1) && evt_at[at+1] == mon.hints[i].hint.session) begin
          repeats++;
        end else begin
          fail($sformatf("stray hint for s%0d in cycle %0d", mon.hints[i].hint.session, at));
        end
      end
      if (di != mon.drops.size()) fail($sformatf("%0d extra drop pulses", mon.drops.size() - di));
    endfunction
  endclass

endpackage
