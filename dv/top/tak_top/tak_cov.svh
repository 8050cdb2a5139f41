  // Functional coverage of the mode space and the event kinds, included in tb_tak_top. Verilator
  // returns 0 from get_coverage(), so dv/coverage.py reads these bins from the coverage data.

  // Mode set of every event, sampled at its start in the ingress
  covergroup cg_event_mode with function sample(bit eight, int dcw, bit bitmap, bit recovery,
                                                 int threshold, int required, int share);
    cp_layers: coverpoint eight { bins six = {0}; bins eight = {1}; }
    cp_dcw: coverpoint dcw { bins width0 = {0}; bins width1 = {1}; bins width2 = {2}; }
    cp_bitmap: coverpoint bitmap { bins off = {0}; bins on = {1}; }
    cp_recovery: coverpoint recovery { bins off = {0}; bins on = {1}; }
    layers_dcw_bitmap_recovery: cross cp_layers, cp_dcw, cp_bitmap, cp_recovery;
    cp_threshold: coverpoint threshold { bins threshold[] = {[4:8]}; }
    cp_required: coverpoint required { bins none = {0}; bins one = {1}; bins several = {[2:8]}; }
    cp_share: coverpoint share { bins share[] = {[0:8]}; }
  endgroup

  // End-event words on m_track
  covergroup cg_event_end with function sample(int flag);
    cp_flag: coverpoint flag {
      bins parity = {0};
      bins tag_ahead = {1};
      bins tag_bad = {2};
      bins tag_behind = {3};
      bins timeout = {4};
      bins hit_cap = {5};
      bins upstream = {6};
      bins join_drop = {7};
      bins ss_range = {8};
      bins road_hits = {9};
      bins comb_cap = {10};
      bins fit_sat = {11};
      bins flushed = {12};
      bins load_hole = {16};
      bins load_format = {17};
      bins check_ovf = {18};
    }
  endgroup

  covergroup cg_comb_cap with function sample(bit reached);
    cp_cap: coverpoint reached { bins not_reached = {0}; bins reached = {1}; }
  endgroup

  // Track words on m_track
  covergroup cg_track with function sample(int missing, int saturated);
    cp_missing: coverpoint missing { bins layer[] = {[0:7]}; ignore_bins full = {-1}; }
    cp_saturated: coverpoint saturated {
      bins p0 = {0};
      bins p1 = {1};
      bins p2 = {2};
      bins p3 = {3};
      bins p4 = {4};
      bins chi2 = {5};
      bins restored = {6};
      ignore_bins none = {-1};
    }
  endgroup

  // Commits, by tag or untagged, between events or while an event arrives
  covergroup cg_commit with function sample(bit by_tag, bit mid_event);
    cp_by_tag: coverpoint by_tag { bins untagged = {0}; bins by_tag = {1}; }
    cp_when: coverpoint mid_event { bins between_events = {0}; bins mid_event = {1}; }
    kind_when: cross cp_by_tag, cp_when;
  endgroup

  // Flush and port reset, once for every unit that is busy at that cycle
  covergroup cg_interrupt with function sample(int unit, bit port_reset);
    cp_unit: coverpoint unit {
      bins ingress = {0};
      bins ssmap = {1};
      bins hitbuf = {2};
      bins bank = {3};
      bins penc = {4};
      bins rw = {5};
      bins mon = {6};
      bins comb = {7};
      bins fit = {8};
      bins dedup = {9};
    }
    cp_kind: coverpoint port_reset { bins flush = {0}; bins port_reset = {1}; }
    unit_kind: cross cp_unit, cp_kind;
  endgroup

  covergroup cg_output_stall with function sample(int port);
    cp_port: coverpoint port {
      bins track_word = {0};
      bins track_end = {1};
      bins mon_word = {2};
      bins mon_last = {3};
    }
  endgroup

  // Chain faults of the merged end-event words on m_mon, and the merge state
  covergroup cg_chain_fault with function sample(int fault);
    cp_fault: coverpoint fault {
      bins form = {`TAK_CF_FORM};
      bins tag = {`TAK_CF_TAG};
      bins timeout = {`TAK_CF_TIMEOUT};
      bins count = {`TAK_CF_COUNT};
      bins lost = {`TAK_CF_LOST};
      bins upstream_chain_error = {5};
    }
  endgroup

  covergroup cg_chain_state with function sample(int change);
    cp_change: coverpoint change {
      bins joined = {0};
      bins lost = {1};
      bins rejoin = {2};
      bins idle_drop = {3};
      bins merge_drop = {4};
      bins flush_open_frame = {5};
    }
  endgroup

  // Defects of the words accepted on s_chain, as the port sees them
  covergroup cg_chain_word with function sample(int defect);
    cp_defect: coverpoint defect {
      bins parity_road = {0};
      bins parity_bitmap = {1};
      bins parity_end = {2};
      bins bad_kind = {3};
      bins end_without_tlast = {4};
      bins orphan_bitmap = {5};
      bins broken_packet = {6};
      bins tlast_on_other_kind = {7};
      bins saturated_count = {8};
      bins flushed_end = {9};
    }
  endgroup

  cg_event_mode   cov_event_mode = new;
  cg_event_end    cov_event_end = new;
  cg_comb_cap     cov_comb_cap = new;
  cg_track        cov_track = new;
  cg_commit       cov_commit = new;
  cg_interrupt    cov_interrupt = new;
  cg_output_stall cov_output_stall = new;
  cg_chain_fault  cov_chain_fault = new;
  cg_chain_state  cov_chain_state = new;
  cg_chain_word   cov_chain_word = new;

  bit cov_rst_n_before = 1'b0;
  bit cov_joined_before;
  bit cov_lost_before;
  bit cov_up_road_open;
  bit [7:0] cov_up_road_tag;

  // A road word with bitmap follows set opens a packet that only a good bitmap word of its tag closes
  function automatic void cov_chain_sample(bit [31:0] word, bit last);
    bit good = !(^word) && word[31:30] != 2'd3;
    bit [1:0] kind = word[31:30];
    if (kind == 2'd3) cov_chain_word.sample(3);
    else if (^word) cov_chain_word.sample(int'(kind));
    if (last) begin
      if (good && kind != 2'd2) cov_chain_word.sample(7);
      if (good && kind == 2'd2 && word[`TAK_ME_ROADS] == 13'h1FFF) cov_chain_word.sample(8);
      if (good && kind == 2'd2 && word[`TAK_ME_FLUSHED]) cov_chain_word.sample(9);
      if (cov_up_road_open) cov_chain_word.sample(6);
      cov_up_road_open = 0;
      return;
    end
    if (!good) begin
      if (cov_up_road_open) cov_chain_word.sample(6);
      cov_up_road_open = 0;
    end else if (kind == 2'd2) begin
      cov_chain_word.sample(4);
      if (cov_up_road_open) cov_chain_word.sample(6);
      cov_up_road_open = 0;
    end else if (kind == 2'd1) begin
      if (!cov_up_road_open) cov_chain_word.sample(5);
      else if (word[`TAK_MB_TAG] != cov_up_road_tag) cov_chain_word.sample(6);
      cov_up_road_open = 0;
    end else begin
      if (cov_up_road_open) cov_chain_word.sample(6);
      cov_up_road_open = word[`TAK_MR_BITMAP_FOLLOWS];
      cov_up_road_tag = word[20:13];
    end
  endfunction

  function automatic int cov_widest(bit [15:0] dcw, bit eight);
    int widest = 0;
    for (int l = 0; l < (eight ? 8 : 6); l++) begin
      int width = (dcw[2*l+:2] == 2'd3) ? 2 : int'(dcw[2*l+:2]);
      if (width > widest) widest = width;
    end
    return widest;
  endfunction

  // The sampling reads signals inside the design, which a netlist run does not have, so the
  // covergroups stay empty there. Variables of this block are static, so none of them is
  // declared with an initial value.
`ifndef TAK_GLS
  always @(posedge clk) begin
    bit [9:0] busy;
    busy = ~{dut.dedup_idle, dut.fit_idle, dut.comb_idle, dut.mon_idle, dut.rw_idle,
             dut.penc_idle, dut.bank_idle, dut.hitbuf_idle, dut.ssmap_idle, dut.ingress_idle};

    // Port reset, at its first cycle
    if (powered && !rst_n && cov_rst_n_before)
      for (int u = 0; u < 10; u++) if (busy[u]) cov_interrupt.sample(u, 1'b1);
    cov_rst_n_before = rst_n;
    if (!rst_n) cov_up_road_open = 0;

    if (rst_n) begin
      if (dut.u_csr.dp_flush)
        for (int u = 0; u < 10; u++) if (busy[u]) cov_interrupt.sample(u, 1'b0);

      // Event start
      if (dut.u_ingress.u_event.start) begin
        bit [31:0] m0;
        bit [31:0] m1;
        bit eight;
        bit [7:0] required;
        m0 = dut.u_ingress.u_event.start_mode0;
        m1 = dut.u_ingress.u_event.start_mode1;
        eight = m0[`TAK_M0_EIGHT];
        required = m0[`TAK_M0_REQUIRED] & (eight ? 8'hFF : 8'h3F);
        cov_event_mode.sample(eight, cov_widest(m1[`TAK_M1_DCW], eight), m0[`TAK_M0_BITMAP_EN],
                              m0[`TAK_M0_RECOVERY_EN], int'(m0[`TAK_M0_THRESHOLD]),
                              $countones(required), int'(m0[`TAK_M0_SHARE]));
      end

      if (dut.u_csr.write_commit) cov_commit.sample(dut.u_csr.w_data_reg[8], lane_in_event.or() != 0);

      // m_track words
      if (m_track_tvalid && !m_track_tready) cov_output_stall.sample(m_track_tlast ? 1 : 0);
      if (m_track_tvalid && m_track_tready) begin
        if (m_track_tlast) begin
          for (int f = 0; f <= 12; f++) if (m_track_tdata[16 + f]) cov_event_end.sample(f);
          for (int f = 16; f <= 18; f++) if (m_track_tdata[48 + f]) cov_event_end.sample(f);
          if (m_track_tdata[174:159] != 0) cov_comb_cap.sample(m_track_tdata[16 + 10]);
        end else begin
          bit [7:0] layers;
          layers = m_track_tdata[141:134];
          cov_track.sample((m_track_tdata[225] && $countones(layers) == 7) ?
                           int'(m_track_tdata[224:222]) : -1, -1);
          for (int s = 0; s < 7; s++) if (m_track_tdata[234 + s]) cov_track.sample(-1, s);
        end
      end

      if (m_mon_tvalid && !m_mon_tready) cov_output_stall.sample(m_mon_tlast ? 3 : 2);

      // Chain
      if (s_chain_tvalid && s_chain_tready) cov_chain_sample(s_chain_tdata, s_chain_tlast);
      if (m_mon_tvalid && m_mon_tready && m_mon_tlast && m_mon_tdata[31:30] == 2'd2) begin
        for (int c = 0; c < `TAK_CHAIN_FAULTS; c++) if (m_mon_tdata[24 + c]) cov_chain_fault.sample(c);
        if (m_mon_tdata[`TAK_ME_CHAIN_ERROR] && m_mon_tdata[`TAK_ME_FAULTS] == 0) cov_chain_fault.sample(5);
      end
      if (dut.u_chain.joined && !cov_joined_before) cov_chain_state.sample(0);
      if (dut.u_chain.lost && !cov_lost_before) cov_chain_state.sample(1);
      if (!dut.u_chain.lost && cov_lost_before && !dut.u_chain.dp_flush && !dut.u_chain.flushing)
        cov_chain_state.sample(2);
      if (dut.u_chain.idle_drop) cov_chain_state.sample(3);
      if (dut.u_chain.drop_count != 0) cov_chain_state.sample(4);
      if (dut.u_chain.dp_flush && dut.u_chain.frame_open) cov_chain_state.sample(5);
    end
    cov_joined_before = rst_n && dut.u_chain.joined;
    cov_lost_before = rst_n && dut.u_chain.lost;
  end
`endif
