module tb_kb_dma;

  import kb_pkg::*;
  import kb_dma_ref_pkg::*;

  localparam int unsigned Ids = 16;
  localparam int unsigned BulkMax = 12;
  localparam longint unsigned StoreRegion = 40'h80_0000_0000;
  localparam longint unsigned LineRegion = 40'h40_0000_0000;

  logic clk;
  logic rst_n = 1'b1;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // cycle watchdog, so a hang fails the test
  initial begin
    repeat (4_000_000) @(posedge clk);
    $fatal(1, "watchdog: the test did not finish in 4_000_000 cycles");
  end

  // design ports
  logic                             cmd_all_clear;
  logic                             cmd_all_abort;
  logic                             arvalid;
  logic                             arready;
  logic           [            3:0] arid;
  logic           [           39:0] araddr;
  logic           [            7:0] arlen;
  logic           [            2:0] arsize;
  logic           [            1:0] arburst;
  logic                             arlock;
  logic           [            3:0] arcache;
  logic           [            2:0] arprot;
  logic                             rvalid;
  logic                             rready;
  logic           [            3:0] rid;
  logic           [          127:0] rdata;
  logic           [            1:0] rresp;
  logic                             rlast;
  logic                             awvalid;
  logic                             awready;
  logic           [            3:0] awid;
  logic           [           39:0] awaddr;
  logic           [            7:0] awlen;
  logic           [            2:0] awsize;
  logic           [            1:0] awburst;
  logic                             awlock;
  logic           [            3:0] awcache;
  logic           [            2:0] awprot;
  logic                             wvalid;
  logic                             wready;
  logic           [          127:0] wdata;
  logic           [           15:0] wstrb;
  logic                             wlast;
  logic                             bvalid;
  logic                             bready;
  logic           [            3:0] bid;
  logic           [            1:0] bresp;
  logic                             desc_valid;
  logic           [           39:0] desc_addr;
  logic           [            2:0] desc_len;
  logic           [            1:0] desc_tag;
  logic                             desc_ready;
  logic                             desc_out_valid;
  logic           [          127:0] desc_out_data;
  logic                             desc_out_last;
  logic           [            1:0] desc_out_tag;
  logic           [LoadClasses-1:0] load_valid;
  kb_load_t       [LoadClasses-1:0] load;
  logic                             load_valid_class[LoadClasses];
  kb_load_t                         load_class      [LoadClasses];
  logic           [LoadClasses-1:0] load_ready;
  logic           [LoadClasses-1:0] load_done;
  logic                             store_valid;
  kb_store_t                        store;
  logic                             store_ready;
  logic                             vpu_valid;
  kb_store_word_t                   vpu_word;
  logic                             vpu_ready;
  logic                             store_done;
  logic                             line_valid;
  logic           [           39:0] line_addr;
  logic                             line_beats;
  logic           [            5:0] line_tag;
  logic                             line_ready;
  logic                             line_out_valid;
  logic           [            5:0] line_out_tag;
  logic                             line_out_beat;
  logic           [          127:0] line_out_data;
  logic                             spad_valid;
  kb_dma_wr_t                       spad;
  logic                             error;
  logic                             error_write;
  logic                             idle;
  logic           [            4:0] reads_in_flight;

  // one driver per class, each on its own variable
  for (genvar c = 0; c < LoadClasses; c++) begin : g_class
    assign load_valid[c] = load_valid_class[c];
    assign load[c] = load_class[c];
  end

  kb_dma u_dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .cmd_all_clear_i        (cmd_all_clear),
      .cmd_all_abort_i        (cmd_all_abort),
      .axi_arvalid_o          (arvalid),
      .axi_arready_i          (arready),
      .axi_arid_o             (arid),
      .axi_araddr_o           (araddr),
      .axi_arlen_o            (arlen),
      .axi_arsize_o           (arsize),
      .axi_arburst_o          (arburst),
      .axi_arlock_o           (arlock),
      .axi_arcache_o          (arcache),
      .axi_arprot_o           (arprot),
      .axi_rvalid_i           (rvalid),
      .axi_rready_o           (rready),
      .axi_rid_i              (rid),
      .axi_rdata_i            (rdata),
      .axi_rresp_i            (rresp),
      .axi_rlast_i            (rlast),
      .axi_awvalid_o          (awvalid),
      .axi_awready_i          (awready),
      .axi_awid_o             (awid),
      .axi_awaddr_o           (awaddr),
      .axi_awlen_o            (awlen),
      .axi_awsize_o           (awsize),
      .axi_awburst_o          (awburst),
      .axi_awlock_o           (awlock),
      .axi_awcache_o          (awcache),
      .axi_awprot_o           (awprot),
      .axi_wvalid_o           (wvalid),
      .axi_wready_i           (wready),
      .axi_wdata_o            (wdata),
      .axi_wstrb_o            (wstrb),
      .axi_wlast_o            (wlast),
      .axi_bvalid_i           (bvalid),
      .axi_bready_o           (bready),
      .axi_bid_i              (bid),
      .axi_bresp_i            (bresp),
      .cmd_dma_desc_valid_i   (desc_valid),
      .cmd_dma_desc_addr_i    (desc_addr),
      .cmd_dma_desc_len_i     (desc_len),
      .cmd_dma_desc_tag_i     (desc_tag),
      .dma_cmd_desc_ready_o   (desc_ready),
      .dma_cmd_desc_valid_o   (desc_out_valid),
      .dma_cmd_desc_data_o    (desc_out_data),
      .dma_cmd_desc_last_o    (desc_out_last),
      .dma_cmd_desc_tag_o     (desc_out_tag),
      .cmd_dma_load_valid_i   (load_valid),
      .cmd_dma_load_i         (load),
      .dma_cmd_load_ready_o   (load_ready),
      .dma_cmd_load_done_o    (load_done),
      .cmd_dma_store_valid_i  (store_valid),
      .cmd_dma_store_i        (store),
      .dma_cmd_store_ready_o  (store_ready),
      .vpu_dma_store_valid_i  (vpu_valid),
      .vpu_dma_store_i        (vpu_word),
      .vpu_dma_store_ready_o  (vpu_ready),
      .dma_cmd_store_done_o   (store_done),
      .gather_dma_line_valid_i(line_valid),
      .gather_dma_line_addr_i (line_addr),
      .gather_dma_line_beats_i(line_beats),
      .gather_dma_line_tag_i  (line_tag),
      .gather_dma_line_ready_o(line_ready),
      .dma_gather_line_valid_o(line_out_valid),
      .dma_gather_line_tag_o  (line_out_tag),
      .dma_gather_line_beat_o (line_out_beat),
      .dma_gather_line_data_o (line_out_data),
      .dma_spad_wr_valid_o    (spad_valid),
      .dma_spad_wr_o          (spad),
      .dma_cmd_error_o        (error),
      .dma_cmd_error_write_o  (error_write),
      .dma_cmd_idle_o         (idle),
      .dma_host_reads_o       (reads_in_flight)
  );

  // results
  int passed;
  int failed;
  bit verbose;
  int errors;
  string test_name;
  longint unsigned cycle;

  // random numbers from a fixed seed
  longint unsigned rng_state;

  function automatic longint unsigned rnd();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return rng_state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  function automatic int unsigned urange(int unsigned lo, int unsigned hi);
    return lo + int'(rnd() % (longint'(hi) - lo + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rnd() % 100) < percent;
  endfunction


  function automatic void fail(string message);
    errors++;
    if (errors <= 10) begin
      $display("  error in %s at cycle %0d: %s", test_name, cycle, message);
    end
  endfunction

  // bus model knobs
  kb_dma_memory mem = new();
  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned ready_percent;
  int unsigned valid_percent;
  bit inject_write_error;

  typedef struct {
    int unsigned     id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    longint unsigned ready_at;
  } read_burst_t;

  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
  } write_burst_t;

  typedef struct {
    longint unsigned ready_at;
    bit              error;
  } write_resp_t;

  read_burst_t             reads                [  $];
  write_burst_t            writes               [  $];
  write_resp_t             resps                [  $];
  bit                      id_busy              [Ids];
  bit                      id_bulk              [Ids];
  int unsigned             ids_out;
  int unsigned             ids_out_max;
  int unsigned             line_pending         [longint unsigned];
  longint unsigned         last_resp_at;
  bit                      read_error_armed;
  bit                      read_error_line_only;

  // store data and expected memory bytes
  bit              [127:0] vpu_queue            [  $];
  byte unsigned            store_expect_bytes   [longint unsigned];
  int unsigned             store_owner          [longint unsigned];
  int unsigned             store_left           [int unsigned];
  int unsigned             stores_open          [  $];
  int unsigned             store_serial;
  int unsigned             stores_done;
  longint unsigned         store_next;

  function automatic int unsigned latency();
    return urange(lat_min, lat_max);
  endfunction

  function automatic int unsigned count_bulk();
    int unsigned n;
    n = 0;
    for (int i = 0; i < Ids; i++) begin
      n += int'(id_busy[i] && id_bulk[i]);
    end
    return n;
  endfunction

  // AXI subordinate with random latency, backpressure and beat interleave
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
      reads.delete();
      writes.delete();
      resps.delete();
      line_pending.delete();
      for (int i = 0; i < Ids; i++) begin
        id_busy[i] = 1'b0;
        id_bulk[i] = 1'b0;
      end
      ids_out = 0;
      last_resp_at = 0;
    end else begin
      cycle++;

      // read address
      if (arvalid && arready) begin
        read_burst_t b;
        longint unsigned first;
        first = araddr & ~40'hf;
        if (id_busy[arid]) fail($sformatf("read ID %0d reused while outstanding", arid));
        if ((first & 40'hfff) + (longint'(arlen) + 1) * 16 > 4096) begin
          fail($sformatf("read burst at %h of %0d beats crosses 4 KiB", araddr, arlen + 1));
        end
        if (arsize != 3'd4 || arburst != 2'b01 || arcache != 4'b0011 || arprot != 3'b000
            || arlock != 1'b0) begin
          fail("read burst attributes");
        end
        id_busy[arid] = 1'b1;
        id_bulk[arid] = 1'b1;
        if (arlen <= 1 && line_pending.exists(araddr) && line_pending[araddr] > 0) begin
          id_bulk[arid] = 1'b0;
          line_pending[araddr]--;
        end
        ids_out++;
        if (ids_out > ids_out_max) ids_out_max = ids_out;
        if (count_bulk() > BulkMax) fail("more than 12 IDs held by bulk reads");
        b.id = arid;
        b.addr = araddr;
        b.len = arlen;
        b.beat = 0;
        b.ready_at = cycle + latency();
        reads.push_back(b);
      end
      arready <= chance(ready_percent);

      // read data, any ready burst each beat
      if (rvalid && rready) begin
        int found;
        found = -1;
        foreach (reads[i]) begin
          if (found < 0 && reads[i].id == rid) found = i;
        end
        if (found < 0) begin
          fail("read beat of no burst");
        end else if (reads[found].beat == reads[found].len) begin
          id_busy[rid] = 1'b0;
          ids_out--;
          reads.delete(found);
        end else begin
          reads[found].beat++;
        end
      end
      if (!rvalid || rready) begin
        automatic int ready_list[$];
        foreach (reads[i]) begin
          if (reads[i].ready_at <= cycle) ready_list.push_back(i);
        end
        if (ready_list.size() > 0 && chance(valid_percent)) begin
          int pick;
          longint unsigned beat_addr;
          pick = ready_list[urange(0, ready_list.size()-1)];
          beat_addr = (reads[pick].addr & ~40'hf) + 16 * reads[pick].beat;
          rvalid <= 1'b1;
          rid <= 4'(reads[pick].id);
          rlast <= (reads[pick].beat == reads[pick].len);
          for (int b = 0; b < 16; b++) begin
            rdata[8*b+:8] <= mem.read(beat_addr + b);
          end
          rresp <= 2'b00;
          if (read_error_armed && reads[pick].addr < StoreRegion
              && (!read_error_line_only || !id_bulk[reads[pick].id])) begin
            rresp <= chance(50) ? 2'b10 : 2'b11;
            read_error_armed = 1'b0;
          end
        end else begin
          rvalid <= 1'b0;
        end
      end

      // write address and data
      if (awvalid && awready) begin
        write_burst_t b;
        if (((awaddr & 40'hff0) + (longint'(awlen) + 1) * 16) > 4096) begin
          fail($sformatf("write burst at %h of %0d beats crosses 4 KiB", awaddr, awlen + 1));
        end
        if (awsize != 3'd4 || awburst != 2'b01 || awcache != 4'b0011 || awprot != 3'b000
            || awlock != 1'b0 || awid != 4'd0) begin
          fail("write burst attributes");
        end
        b.addr = awaddr;
        b.len  = awlen;
        b.beat = 0;
        writes.push_back(b);
      end
      awready <= chance(ready_percent);

      if (wvalid && wready) begin
        if (writes.size() == 0) begin
          fail("write data before its address");
        end else begin
          longint unsigned beat_addr;
          beat_addr = (writes[0].addr & ~40'hf) + 16 * writes[0].beat;
          if (wlast != (writes[0].beat == writes[0].len)) fail("wlast on the wrong beat");
          for (int b = 0; b < 16; b++) begin
            if (wstrb[b]) begin
              if (beat_addr + b < writes[0].addr) fail("strobe below the burst address");
              store_byte_written(beat_addr + b, wdata[8*b+:8]);
            end
          end
          if (writes[0].beat == writes[0].len) begin
            write_resp_t r;
            r.ready_at = cycle + latency();
            if (r.ready_at < last_resp_at) r.ready_at = last_resp_at;
            last_resp_at = r.ready_at;
            r.error = inject_write_error;
            inject_write_error = 1'b0;
            resps.push_back(r);
            void'(writes.pop_front());
          end else begin
            writes[0].beat++;
          end
        end
      end
      wready <= chance(ready_percent);

      // write responses in order
      if (bvalid && bready) begin
        void'(resps.pop_front());
      end
      if (!bvalid || bready) begin
        if (resps.size() > 0 && resps[0].ready_at <= cycle && chance(valid_percent)) begin
          bvalid <= 1'b1;
          bresp  <= resps[0].error ? (chance(50) ? 2'b10 : 2'b11) : 2'b00;
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
  end

  // reads in flight as the DMA reports them, settled after the clock edge
  always @(negedge clk) begin
    if (rst_n && (int'(reads_in_flight) != ids_out)) begin
      fail($sformatf("%0d reads in flight reported, %0d on the bus", reads_in_flight, ids_out));
    end
  end

  // expected on-chip writes of the loads in flight
  typedef struct {
    int unsigned serial;
    int unsigned pending;
    longint unsigned keys[$];
  } load_record_t;

  bit           [255:0] expect_data      [longint unsigned];
  bit                   expect_wide      [longint unsigned];
  int unsigned          expect_owner     [longint unsigned];
  int unsigned          pending_of       [int unsigned];
  load_record_t         loads_open       [LoadClasses]      [$];
  int unsigned          load_serial;
  int unsigned          loads_done;
  int unsigned          spad_writes;
  bit                   writes_forbidden;

  function automatic longint unsigned wr_key(kb_dst_e dst, int unsigned bank, int unsigned addr);
    return (longint'(dst) << 32) | (longint'(bank) << 16) | addr;
  endfunction

  always @(posedge clk) begin
    if (rst_n && spad_valid) begin
      longint unsigned key;
      spad_writes++;
      if (writes_forbidden || error) fail("on-chip write after an error or abort");
      key = wr_key(spad.dst, spad.bank, spad.addr);
      if (!expect_data.exists(key)) begin
        fail($sformatf("unexpected write dst %0d bank %0d addr %0d", spad.dst, spad.bank, spad.addr
             ));
      end else begin
        if (expect_data[key] != spad.data || expect_wide[key] != spad.wide) begin
          fail($sformatf(
               "write dst %0d bank %0d addr %0d data %h, expected %h",
               spad.dst,
               spad.bank,
               spad.addr,
               spad.data,
               expect_data[key]
               ));
        end
        pending_of[expect_owner[key]]--;
        expect_data.delete(key);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < LoadClasses; c++) begin
        if (load_done[c]) begin
          if (writes_forbidden || error) fail("load done after an error or abort");
          if (loads_open[c].size() == 0) begin
            fail($sformatf("load done of class %0d with no load open", c));
          end else begin
            load_record_t r;
            r = loads_open[c].pop_front();
            if (pending_of[r.serial] != 0) begin
              fail($sformatf("load %0d done with %0d writes missing", r.serial, pending_of[r.serial]
                   ));
            end
            foreach (r.keys[k]) begin
              if (expect_owner.exists(r.keys[k]) && expect_owner[r.keys[k]] == r.serial) begin
                expect_data.delete(r.keys[k]);
                expect_owner.delete(r.keys[k]);
              end
            end
            loads_done++;
          end
        end
      end
    end
  end

  // a load waits until no earlier load of the test still owns one of its words
  task automatic issue_load(int c, kb_load_t ld);
    ref_write_t w[$];
    string problem;
    load_record_t r;
    bit clash;
    load_expect(ld, mem, w, problem);
    if (problem != "") fail(problem);
    do begin
      clash = 1'b0;
      foreach (w[i]) begin
        if (expect_owner.exists(wr_key(w[i].dst, w[i].bank, w[i].addr))) clash = 1'b1;
      end
      if (clash) @(posedge clk);
    end while (clash);
    r.serial = load_serial++;
    pending_of[r.serial] = w.size();
    foreach (w[i]) begin
      longint unsigned key;
      key = wr_key(w[i].dst, w[i].bank, w[i].addr);
      if (expect_owner.exists(key)) fail("load writes one word twice");
      expect_data[key]  = w[i].data;
      expect_wide[key]  = w[i].wide;
      expect_owner[key] = r.serial;
      r.keys.push_back(key);
    end
    loads_open[c].push_back(r);
    if (verbose) begin
      $display("  load %0d class %0d dst %0d base %h size %0d last %0d group %0d strides %0d %0d",
               r.serial, c, ld.map.dst, ld.box.base, ld.box.elem_bytes, ld.box.elem_last_bytes,
               ld.box.group_dim, ld.box.stride0, ld.box.stride1);
      $display("    counts %0d %0d %0d %0d words %0d", ld.box.count0, ld.box.count1, ld.box.count2,
               ld.box.count3, w.size());
    end
    // drive from the falling edge, so a new request never meets the drop of the previous one
    @(negedge clk);
    load_valid_class[c] <= 1'b1;
    load_class[c] <= ld;
    do @(posedge clk); while (!load_ready[c]);
    load_valid_class[c] <= 1'b0;
  endtask

  function automatic void store_byte_written(longint unsigned addr, byte unsigned value);
    if (!store_expect_bytes.exists(addr)) begin
      fail($sformatf("store wrote byte %h outside its elements", addr));
    end else begin
      if (store_expect_bytes[addr] != value) begin
        fail($sformatf("store byte %h is %h, expected %h", addr, value, store_expect_bytes[addr]));
      end
      store_left[store_owner[addr]]--;
      store_expect_bytes.delete(addr);
    end
    mem.write(addr, value);
  endfunction

  always @(posedge clk) begin
    if (rst_n && store_done) begin
      if (writes_forbidden || error) fail("store done after an error or abort");
      if (stores_open.size() == 0) begin
        fail("store done with no store open");
      end else begin
        int unsigned s;
        s = stores_open.pop_front();
        if (store_left[s] != 0)
          fail($sformatf("store %0d done with %0d bytes unwritten", s, store_left[s]));
        stores_done++;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vpu_valid <= 1'b0;
    end else if (cmd_all_clear) begin
      vpu_valid <= 1'b0;
    end else begin
      bit taken;
      taken = vpu_valid && vpu_ready;
      if (taken) void'(vpu_queue.pop_front());
      if (!vpu_valid || taken) begin
        if (vpu_queue.size() > 0 && chance(valid_percent)) begin
          vpu_valid <= 1'b1;
          vpu_word.data <= vpu_queue[0];
          vpu_word.last <= (vpu_queue.size() == 1);
        end else begin
          vpu_valid <= 1'b0;
        end
      end
    end
  end

  task automatic issue_store(kb_store_t st);
    bit [127:0] words[$];
    byte unsigned bytes[longint unsigned];
    int unsigned serial;
    for (longint i = 0; i < box_count(st.box); i++) begin
      words.push_back({rnd(), rnd()});
    end
    store_expect(st, words, bytes);
    serial = store_serial++;
    store_left[serial] = bytes.size();
    foreach (bytes[a]) begin
      if (store_expect_bytes.exists(a)) fail("stores of the test overlap");
      store_expect_bytes[a] = bytes[a];
      store_owner[a] = serial;
    end
    stores_open.push_back(serial);
    if (verbose) begin
      $display("  store %0d base %h size %0d last %0d group %0d stride0 %0d counts %0d %0d %0d %0d",
               serial, st.box.base, st.box.elem_bytes, st.box.elem_last_bytes, st.box.group_dim,
               st.box.stride0, st.box.count0, st.box.count1, st.box.count2, st.box.count3);
    end
    @(negedge clk);
    store_valid <= 1'b1;
    store <= st;
    do @(posedge clk); while (!store_ready);
    store_valid <= 1'b0;
    foreach (words[i]) vpu_queue.push_back(words[i]);
  endtask

  // line reads
  typedef struct {
    longint unsigned addr;
    bit              beats;
    bit [1:0]        seen;
  } line_record_t;

  line_record_t lines_open [int unsigned];
  int unsigned  lines_done;

  always @(posedge clk) begin
    if (rst_n && line_out_valid) begin
      if (writes_forbidden || error) fail("line data after an error or abort");
      if (!lines_open.exists(line_out_tag)) begin
        fail($sformatf("line data for tag %0d not requested", line_out_tag));
      end else begin
        longint unsigned a;
        bit [127:0] expected;
        a = lines_open[line_out_tag].addr + 16 * line_out_beat;
        for (int b = 0; b < 16; b++) expected[8*b+:8] = mem.read(a + b);
        if (expected != line_out_data)
          fail($sformatf("line %0d beat %0d data", line_out_tag, line_out_beat));
        if (lines_open[line_out_tag].seen[line_out_beat]) fail("line beat returned twice");
        if (line_out_beat && !lines_open[line_out_tag].beats) fail("second beat of a short line");
        lines_open[line_out_tag].seen[line_out_beat] = 1'b1;
        if (lines_open[line_out_tag].seen == {lines_open[line_out_tag].beats, 1'b1}) begin
          lines_open.delete(line_out_tag);
          lines_done++;
        end
      end
    end
  end

  task automatic issue_line(longint unsigned addr, bit beats, int unsigned tag);
    line_record_t r;
    while (lines_open.exists(tag)) @(posedge clk);
    r.addr = addr;
    r.beats = beats;
    r.seen = 2'b00;
    lines_open[tag] = r;
    if (beats && ((addr & 40'hff0) == 40'hff0)) begin
      line_pending[addr] = line_pending.exists(addr) ? line_pending[addr] + 1 : 1;
      line_pending[addr+16] = line_pending.exists(addr + 16) ? line_pending[addr+16] + 1 : 1;
    end else begin
      line_pending[addr] = line_pending.exists(addr) ? line_pending[addr] + 1 : 1;
    end
    @(negedge clk);
    line_valid <= 1'b1;
    line_addr  <= addr;
    line_beats <= beats;
    line_tag   <= 6'(tag);
    do @(posedge clk); while (!line_ready);
    line_valid <= 1'b0;
  endtask

  // descriptor fetch
  bit [127:0] desc_beats[$];
  bit         desc_lasts[$];
  bit [127:0] tag_beats [4] [$];
  bit         tag_lasts [4] [$];

  always @(posedge clk) begin
    if (rst_n && desc_out_valid) begin
      if (writes_forbidden || error) fail("descriptor data after an error or abort");
      desc_beats.push_back(desc_out_data);
      desc_lasts.push_back(desc_out_last);
      tag_beats[desc_out_tag].push_back(desc_out_data);
      tag_lasts[desc_out_tag].push_back(desc_out_last);
    end
  end

  // error pulses
  int unsigned error_count;
  bit          error_was_write;

  always @(posedge clk) begin
    if (rst_n && error) begin
      error_count++;
      error_was_write = error_write;
    end
  end

  // test flow helpers
  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  function automatic bit all_done();
    for (int c = 0; c < LoadClasses; c++) begin
      if (loads_open[c].size() != 0) return 1'b0;
    end
    return (stores_open.size() == 0) && (lines_open.size() == 0) && (vpu_queue.size() == 0);
  endfunction

  task automatic wait_all(int unsigned limit);
    int unsigned n;
    n = 0;
    while (!all_done() && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (!all_done()) fail("time-out waiting for loads, stores and lines");
    n = 0;
    while (!idle && n < 100) begin
      @(posedge clk);
      n++;
    end
    if (!idle) fail("not idle after the traffic ended");
  endtask

  task automatic wait_idle(int unsigned limit);
    int unsigned n;
    n = 0;
    while (!(idle && reads.size() == 0 && writes.size() == 0 && resps.size() == 0)
           && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (!idle) fail("time-out waiting for idle");
    if (reads.size() != 0 || writes.size() != 0 || resps.size() != 0) begin
      fail("bus transactions left after idle");
    end
  endtask

  function automatic void forget_expectations();
    expect_data.delete();
    expect_wide.delete();
    expect_owner.delete();
    for (int c = 0; c < LoadClasses; c++) loads_open[c].delete();
    store_expect_bytes.delete();
    store_owner.delete();
    stores_open.delete();
    vpu_queue.delete();
    lines_open.delete();
    line_pending.delete();
    desc_beats.delete();
    desc_lasts.delete();
  endfunction

  task automatic clear_block();
    @(posedge clk);
    cmd_all_clear <= 1'b1;
    @(posedge clk);
    cmd_all_clear <= 1'b0;
    @(posedge clk);
  endtask

  task automatic begin_test(string name);
    test_name = name;
    errors = 0;
  endtask

  task automatic end_test();
    if (errors == 0) begin
      passed++;
      $display("PASS %s", test_name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", test_name, errors);
    end
  endtask

  task automatic bus_default();
    lat_min = 20;
    lat_max = 400;
    ready_percent = 70;
    valid_percent = 70;
  endtask

  // load construction
  function automatic kb_load_t make_load(kb_dst_e dst, bit buffer);
    kb_load_t ld;
    ld = '0;
    ld.box.count0 = 1;
    ld.box.count1 = 1;
    ld.box.count2 = 1;
    ld.box.count3 = 1;
    ld.box.elem_bytes = 16;
    ld.box.elem_last_bytes = 16;
    ld.map.dst = dst;
    ld.map.buffer = buffer;
    return ld;
  endfunction

  function automatic kb_dst_e class_dst(int c);
    if (c == LoadAct) return DstAct;
    if (c == LoadWgt) return DstWgt;
    return chance(50) ? DstPar : DstOfs;
  endfunction

  // a row-major activation box: x along dim 0, y along dim 1, group along dim 2
  function automatic kb_load_t act_box(
      longint unsigned base, int unsigned size, int unsigned last_size, int unsigned stride0,
      int unsigned width, int unsigned height, int unsigned groups, bit buffer);
    kb_load_t ld;
    ld = make_load(DstAct, buffer);
    ld.box.base = base;
    ld.box.elem_bytes = size;
    ld.box.elem_last_bytes = last_size;
    ld.box.group_dim = 2;
    ld.box.count0 = width;
    ld.box.count1 = height;
    ld.box.count2 = groups;
    ld.box.stride0 = stride0;
    ld.box.stride1 = stride0 * width + urange(0, 40);
    ld.box.stride2 = ld.box.stride1 * height + urange(0, 40);
    ld.map.x_dim = 0;
    ld.map.y_dim = 1;
    ld.map.half_width = (width + 1) / 2;
    ld.map.plane = ((height + 1) / 2) * ld.map.half_width;
    return ld;
  endfunction

  function automatic kb_load_t linear_box(kb_dst_e dst, longint unsigned base, int unsigned size,
                                          int unsigned last_size, int unsigned stride0,
                                          int unsigned count0, int unsigned count1,
                                          int unsigned word_base, bit buffer);
    kb_load_t ld;
    ld = make_load(dst, buffer);
    ld.box.base = base;
    ld.box.elem_bytes = size;
    ld.box.elem_last_bytes = last_size;
    ld.box.group_dim = 0;
    ld.box.count0 = count0;
    ld.box.count1 = count1;
    ld.box.stride0 = stride0;
    ld.box.stride1 = stride0 * count0 + urange(0, 64);
    ld.map.word_base = word_base;
    ld.map.word_stride1 = count0;
    return ld;
  endfunction

  // weight chunk: 16-byte unit_count from a 32-byte aligned base, whole 256-bit words
  function automatic kb_load_t weight_box(longint unsigned base, int unsigned unit_count,
                                          int unsigned rows, int unsigned word_base, bit buffer);
    kb_load_t ld;
    ld = make_load(DstWgt, buffer);
    ld.box.base = base & ~40'h1f;
    ld.box.count0 = unit_count;
    ld.box.count1 = rows;
    ld.box.stride0 = 16;
    ld.box.stride1 = (unit_count * 16 + 32 * urange(0, 3));
    ld.map.word_base = word_base & ~11'h1;
    ld.map.word_stride1 = unit_count;
    return ld;
  endfunction

  function automatic kb_store_t store_box(
      int unsigned size, int unsigned last_size, int unsigned stride0, int unsigned count0,
      int unsigned count1, int unsigned count2, int unsigned start);
    kb_store_t st;
    longint unsigned span;
    st = '0;
    st.box.base = store_next + start;
    st.box.elem_bytes = size;
    st.box.elem_last_bytes = last_size;
    st.box.group_dim = 0;
    st.box.count0 = count0;
    st.box.count1 = count1;
    st.box.count2 = count2;
    st.box.count3 = 1;
    st.box.stride0 = stride0;
    st.box.stride1 = stride0 * (count0 - 1) + ((size > last_size) ? size : last_size) +
        urange(0, 48);
    st.box.stride2 = st.box.stride1 * count1 + urange(0, 48);
    span = longint'(st.box.stride2) * count2 + 64 + start;
    store_next += (span + 4095) & ~64'hfff;
    return st;
  endfunction

  // random bases for loads, sometimes just short of a page end
  function automatic longint unsigned load_base(int unsigned align);
    longint unsigned base;
    base = 40'h01_0000_0000 + (longint'(urange(0, 4095)) << 12);
    if (chance(40)) begin
      base += 4096 - urange(1, 80);
    end else begin
      base += urange(0, 4095);
    end
    return base & ~longint'(align - 1);
  endfunction

  function automatic int unsigned stride_for(int unsigned size);
    return chance(50) ? size : size + urange(1, 40);
  endfunction

  // pixels along dimension 1 and 2, channel groups along dimension 0
  function automatic kb_load_t act_box_groups_inner(longint unsigned base, int unsigned size,
                                                    int unsigned width, int unsigned height,
                                                    int unsigned groups, bit buffer);
    kb_load_t ld;
    ld = make_load(DstAct, buffer);
    ld.box.base = base;
    ld.box.elem_bytes = size;
    ld.box.elem_last_bytes = urange(1, 16);
    ld.box.group_dim = 0;
    ld.box.count0 = groups;
    ld.box.count1 = width;
    ld.box.count2 = height;
    ld.box.stride0 = stride_for(size);
    ld.box.stride1 = ld.box.stride0 * groups + urange(0, 40);
    ld.box.stride2 = ld.box.stride1 * width + urange(0, 40);
    ld.map.x_dim = 1;
    ld.map.y_dim = 2;
    ld.map.half_width = (width + 1) / 2;
    ld.map.plane = ((height + 1) / 2) * ld.map.half_width;
    return ld;
  endfunction

  function automatic kb_load_t random_load(int c);
    kb_load_t ld;
    kb_dst_e dst;
    int unsigned size;
    int unsigned last_size;
    int unsigned stride;
    int unsigned count0;
    int unsigned count1;
    longint unsigned base;
    dst = class_dst(c);
    size = urange(1, 16);
    last_size = urange(1, 16);
    stride = stride_for(size);
    base = load_base(1);
    if (dst == DstAct && chance(30)) begin
      ld = act_box_groups_inner(base, size, urange(1, 12), urange(1, 6), urange(1, 4), chance(50));
    end else if (dst == DstAct) begin
      count0 = urange(1, 24);
      count1 = urange(1, 6);
      ld = act_box(base, size, last_size, stride, count0, count1, urange(1, 3), chance(50));
      // attention windows start at a level's own word
      if (chance(30)) begin
        ld.map.word_base = 11'(urange(0, 1023));
      end
    end else if (dst == DstWgt) begin
      count0 = 2 * urange(1, 64);
      count1 = urange(1, 3);
      ld = weight_box(load_base(32), count0, count1, urange(0, 1023 - count0 * count1) * 2,
                      chance(50));
    end else begin
      count0 = urange(1, 64);
      count1 = urange(1, 4);
      ld = linear_box(
          dst,
          base,
          size,
          last_size,
          stride,
          count0,
          count1,
          urange(
              0, 2047 - count0 * count1
          ),
          chance(
              50)
      );
      ld.box.group_dim = urange(0, 3);
    end
    if (chance(5)) begin
      case (urange(
          0, 3
      ))
        0: ld.box.count0 = 0;
        1: ld.box.count1 = 0;
        2: ld.box.count2 = 0;
        default: ld.box.count3 = 0;
      endcase
    end
    return ld;
  endfunction

  function automatic kb_store_t random_store();
    int unsigned size;
    int unsigned last_size;
    int unsigned stride;
    int unsigned count0;
    kb_store_t   st;
    size = urange(1, 16);
    last_size = urange(1, 16);
    stride = stride_for(size);
    count0 = urange(1, 40);
    // a group dimension other than 0 gives whole runs of the last size, which must not overlap
    if (chance(50)) begin
      stride = stride_for((size > last_size) ? size : last_size);
    end
    st = store_box(size, last_size, stride, count0, urange(1, 3), urange(1, 2), urange(0, 4095));
    if (stride >= size && stride >= last_size) st.box.group_dim = urange(0, 2);
    if (chance(5)) st.box.count1 = 0;
    return st;
  endfunction

  int unsigned next_tag;

  task automatic random_line();
    longint unsigned addr;
    addr = LineRegion + (longint'(urange(0, 65535)) << 4);
    if (chance(30)) addr = addr | 40'hff0;
    next_tag = (next_tag + 1) % 64;
    issue_line(addr, chance(70), next_tag);
  endtask

  task automatic random_loads(int c, int unsigned loads);
    for (int i = 0; i < loads; i++) begin
      issue_load(c, random_load(c));
      if (chance(30)) wait_cycles(urange(1, 50));
    end
  endtask

  task automatic random_traffic(int unsigned loads, int unsigned stores, int unsigned lines);
    fork
      random_loads(LoadAct, loads);
      random_loads(LoadWgt, loads);
      random_loads(LoadPof, loads);
      begin
        for (int i = 0; i < stores; i++) begin
          issue_store(random_store());
          if (chance(30)) wait_cycles(urange(1, 50));
        end
      end
      begin
        for (int i = 0; i < lines; i++) begin
          random_line();
          if (chance(50)) wait_cycles(urange(1, 20));
        end
      end
    join
  endtask

  task automatic reset_block();
    rst_n = 1'b0;
    cmd_all_clear = 1'b0;
    cmd_all_abort = 1'b0;
    desc_valid = 1'b0;
    desc_len = 3'd7;
    desc_tag = 2'd0;
    for (int c = 0; c < LoadClasses; c++) load_valid_class[c] = 1'b0;
    store_valid = 1'b0;
    line_valid  = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
  endtask

  task automatic check_reset_outputs(string where);
    if (arvalid || awvalid || wvalid || rready || bready || spad_valid || desc_out_valid
        || line_out_valid) begin
      fail($sformatf("bus or on-chip port active %s", where));
    end
  endtask

  // tests
  task automatic test_reset_idle();
    begin_test("reset_idle");
    rst_n = 1'b0;
    repeat (3) begin
      @(posedge clk);
      check_reset_outputs("in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    check_reset_outputs("before the first clock after reset");
    wait_cycles(2);
    if (!idle) fail("not idle after reset");
    end_test();
  endtask

  task automatic test_desc_fetch();
    longint unsigned addrs[$];
    begin_test("desc_fetch");
    bus_default();
    desc_beats.delete();
    desc_lasts.delete();
    for (int i = 0; i < 4; i++) begin
      longint unsigned a;
      a = (40'h02_0000_0000 + (longint'(urange(0, 1 << 20)) << 7)) & ~40'h7f;
      addrs.push_back(a);
      @(negedge clk);
      desc_valid <= 1'b1;
      desc_addr  <= a;
      desc_len   <= 3'd7;
      desc_tag   <= 2'd0;
      do @(posedge clk); while (!desc_ready);
      desc_valid <= 1'b0;
      while (desc_beats.size() < 8 * (i + 1)) @(posedge clk);
    end
    foreach (desc_beats[i]) begin
      bit [127:0] expected;
      for (int b = 0; b < 16; b++) expected[8*b+:8] = mem.read(addrs[i/8] + 16 * (i % 8) + b);
      if (desc_beats[i] != expected) fail($sformatf("descriptor beat %0d data", i));
      if (desc_lasts[i] != (i % 8 == 7)) fail($sformatf("descriptor beat %0d last", i));
    end
    wait_idle(2000);
    end_test();
  endtask

  // Eight-beat reads on tag 0 and two-beat reads on tags 1 and 2, with up to three in flight.
  // The beats of each tag must come in request order with the right last flags, whatever the
  // order of the memory's responses.
  task automatic test_desc_tags();
    longint unsigned addrs[4][$];
    int lengths[4][$];
    int requested[4];
    int received;
    int wanted;
    begin_test("desc_tags");
    bus_default();
    for (int t = 0; t < 4; t++) begin
      tag_beats[t].delete();
      tag_lasts[t].delete();
      requested[t] = 0;
    end
    wanted = 0;
    for (int i = 0; i < 24; i++) begin
      int tag;
      int beats;
      longint unsigned a;
      tag = i % 3;
      beats = (tag == 0) ? 8 : 2;
      a = (40'h02_0000_0000 + (longint'(urange(0, 1 << 20)) << 7)) & ~40'h1f;
      if (tag == 0) a = a & ~40'h7f;
      // at most one read of a tag in flight, as the command processor issues them
      while (tag_beats[tag].size() < requested[tag]) @(posedge clk);
      addrs[tag].push_back(a);
      lengths[tag].push_back(beats);
      requested[tag] += beats;
      wanted += beats;
      @(negedge clk);
      desc_valid <= 1'b1;
      desc_addr  <= a;
      desc_len   <= 3'(beats - 1);
      desc_tag   <= 2'(tag);
      do @(posedge clk); while (!desc_ready);
      desc_valid <= 1'b0;
    end
    do begin
      @(posedge clk);
      received = 0;
      for (int t = 0; t < 4; t++) received += tag_beats[t].size();
    end while (received < wanted);
    for (int t = 0; t < 3; t++) begin
      int beat;
      beat = 0;
      foreach (addrs[t][r]) begin
        for (int k = 0; k < lengths[t][r]; k++) begin
          bit [127:0] expected;
          for (int b = 0; b < 16; b++) expected[8*b+:8] = mem.read(addrs[t][r] + 16 * k + b);
          if (tag_beats[t][beat] != expected) fail($sformatf("tag %0d beat %0d data", t, beat));
          if (tag_lasts[t][beat] != (k == lengths[t][r] - 1)) begin
            fail($sformatf("tag %0d beat %0d last", t, beat));
          end
          beat++;
        end
      end
    end
    if (tag_beats[3].size() != 0) fail("beats on an unused tag");
    wait_idle(2000);
    end_test();
  endtask

  task automatic test_load_sizes(bit contiguous);
    begin_test(contiguous ? "load_sizes_contiguous" : "load_sizes_strided");
    bus_default();
    for (int size = 1; size <= 16; size++) begin
      for (int rep = 0; rep < 2; rep++) begin
        int unsigned stride;
        stride = contiguous ? size : size + urange(1, 24);
        issue_load(LoadAct, act_box(
                   load_base(
                       1
                   ),
                   size,
                   urange(
                       1, 16
                   ),
                   stride,
                   urange(
                       2, 20
                   ),
                   urange(
                       1, 4
                   ),
                   urange(
                       1, 2
                   ),
                   rep[0]
                   ));
        issue_load(LoadPof, linear_box(
                   DstOfs,
                   load_base(
                       1
                   ),
                   size,
                   urange(
                       1, 16
                   ),
                   stride,
                   urange(
                       2, 40
                   ),
                   urange(
                       1, 3
                   ),
                   urange(
                       0, 1900
                   ),
                   rep[0]
                   ));
      end
    end
    wait_all(400000);
    end_test();
  endtask

  int unsigned split_sizes[8] = '{1, 3, 5, 7, 12, 13, 15, 16};

  task automatic test_page_splits();
    begin_test("load_page_splits");
    bus_default();
    for (int k = 0; k < 8; k++) begin
      int unsigned size;
      longint unsigned base;
      size = split_sizes[k];
      // a long run over several page ends, starting just short of one
      base = 40'h03_0000_0000 + (longint'(k) << 16) + 4096 - urange(1, 40);
      issue_load(
          LoadPof, linear_box(
          DstOfs, base, size, urange(1, 16), size, (size < 4) ? 2000 : urange(600, 1000), 1, 0, k[0]
          ));
      // one element across the page end
      issue_load(LoadAct, act_box(
                 40'h03_8000_0000 + (longint'(k) << 16) + 4096 - size / 2,
                 size,
                 size,
                 size,
                 urange(
                     1, 3
                 ),
                 1,
                 1,
                 k[0]
                 ));
    end
    // elements far apart, each one across a page end
    for (int size = 2; size <= 16; size++) begin
      kb_load_t ld;
      ld = linear_box(
          DstPar,
          40'h03_c000_0000 + (longint'(size) << 20) + 4096 - 1,
          size,
          size,
          4096,
          6,
          1,
          0,
          size[0]
      );
      issue_load(LoadPof, ld);
    end
    wait_all(400000);
    end_test();
  endtask

  task automatic test_destinations();
    begin_test("all_destinations");
    bus_default();
    fork
      begin
        for (int i = 0; i < 6; i++) begin
          issue_load(LoadAct, act_box(
                     load_base(1), 16, 16, 16, urange(4, 24), urange(2, 8), urange(1, 3), i[0]));
        end
      end
      begin
        for (int i = 0; i < 6; i++) begin
          issue_load(LoadWgt, weight_box(load_base(32), 2 * urange(8, 128), 1, 0, i[0]));
        end
      end
      begin
        for (int i = 0; i < 6; i++) begin
          issue_load(LoadPof, linear_box(DstPar, load_base(16), 16, 16, 16, 16, 1, 0, i[0]));
          issue_load(LoadPof, linear_box(
                     DstOfs, load_base(1), 3, 3, 3, urange(10, 200), 2, urange(0, 1000), i[0]));
        end
      end
    join
    wait_all(400000);
    end_test();
  endtask

  task automatic test_weights();
    begin_test("weight_assembly");
    bus_default();
    ready_percent = 40;
    for (int i = 0; i < 6; i++) begin
      longint unsigned base;
      // 32-byte aligned, a few words before a page end
      base = 40'h04_0000_0000 + (longint'(i) << 16) + 4096 - 32 * urange(1, 8);
      issue_load(LoadWgt, weight_box(
                 base, 2 * urange(64, 300), urange(1, 2), 2 * urange(0, 50), i[0]));
    end
    wait_all(400000);
    end_test();
  endtask

  // odd numbers of 16-byte units, so every run ends on a lone low half
  task automatic test_weight_half_words();
    begin_test("weight_half_words");
    bus_default();
    for (int i = 0; i < 8; i++) begin
      kb_load_t ld;
      longint unsigned base;
      int unsigned unit_total;
      int unsigned rows;
      int unsigned word_base;
      unit_total = 2 * urange(0, 40) + 1;
      base = 40'h04_8000_0000 + (longint'(i) << 16) + 32 * urange(0, 200);
      rows = urange(1, 3);
      word_base = 2 * urange(0, 50);
      ld = weight_box(base, unit_total, rows, word_base, i[0]);
      ld.map.word_stride1 = 11'(unit_total + 1);
      ld.box.stride1 = unit_total * 16 + 16 + 32 * urange(0, 3);
      issue_load(LoadWgt, ld);
    end
    wait_all(200000);
    end_test();
  endtask

  task automatic test_zero_counts();
    begin_test("zero_counts");
    bus_default();
    for (int i = 0; i < 8; i++) begin
      kb_load_t ld;
      ld = act_box(load_base(1), 16, 16, 16, 4, 2, 1, i[0]);
      issue_load(LoadAct, ld);
      ld = act_box(load_base(1), 8, 8, 8, 4, 2, 1, !i[0]);
      case (i % 4)
        0: ld.box.count0 = 0;
        1: ld.box.count1 = 0;
        2: ld.box.count2 = 0;
        default: ld.box.count3 = 0;
      endcase
      issue_load(LoadAct, ld);
    end
    wait_all(100000);
    if (loads_done != load_serial) fail("done pulses differ from loads");
    end_test();
  endtask

  task automatic test_lines();
    begin_test("gather_lines");
    bus_default();
    for (int i = 0; i < 60; i++) begin
      longint unsigned addr;
      addr = LineRegion + (longint'(urange(0, 4095)) << 12) + (longint'(urange(0, 255)) << 4);
      if (i % 3 == 0) addr |= 40'hff0;
      issue_line(addr, (i % 4) != 1, i);
    end
    wait_all(100000);
    end_test();
  endtask

  task automatic test_stores();
    begin_test("stores");
    bus_default();
    for (int size = 1; size <= 16; size++) begin
      issue_store(store_box(size, urange(1, 16), size, urange(1, 40), urange(1, 2), 1, urange(0, 31)
                  ));
      issue_store(
          store_box(
          size, urange(1, 16), size + urange(1, 20), urange(1, 8), 2, 1, 4096 - urange(1, 40)));
    end
    // long runs over page ends and an empty store in between
    issue_store(store_box(16, 16, 16, 600, 1, 1, 4096 - 24));
    begin
      kb_store_t st;
      st = store_box(4, 4, 4, 4, 1, 1, 0);
      st.box.count2 = 0;
      issue_store(st);
    end
    issue_store(store_box(5, 3, 5, 1000, 1, 1, 4096 - 7));
    wait_all(400000);
    end_test();
  endtask

  task automatic test_read_error();
    begin_test("read_error_drain");
    bus_default();
    error_count = 0;
    fork
      issue_load(LoadAct, act_box(load_base(1), 16, 16, 40, 24, 6, 2, 1'b0));
      issue_line(LineRegion + 40'h1230, 1'b1, 5);
    join
    wait_cycles(30);
    read_error_armed = 1'b1;
    for (int n = 0; n < 20000 && error_count == 0; n++) @(posedge clk);
    if (error_count != 1) fail("no read error reported");
    if (error_was_write) fail("read error reported as a write error");
    writes_forbidden = 1'b1;
    wait_idle(20000);
    forget_expectations();
    clear_block();
    writes_forbidden = 1'b0;
    issue_load(LoadAct, act_box(load_base(1), 7, 7, 7, 10, 3, 1, 1'b1));
    wait_all(100000);
    end_test();
  endtask

  // an error response on a gather line drains and clears like any other read error
  task automatic test_line_error();
    begin_test("line_error_drain");
    bus_default();
    error_count = 0;
    fork
      issue_load(LoadAct, act_box(load_base(1), 16, 16, 40, 24, 6, 2, 1'b0));
      for (int i = 0; i < 8; i++) begin
        issue_line(LineRegion + (longint'(i) << 12) + 40'h5a0, 1'b1, 30 + i);
      end
    join
    read_error_line_only = 1'b1;
    read_error_armed = 1'b1;
    for (int n = 0; n < 20000 && error_count == 0; n++) @(posedge clk);
    if (error_count != 1) fail("no read error reported");
    if (error_was_write) fail("read error reported as a write error");
    writes_forbidden = 1'b1;
    wait_idle(20000);
    read_error_line_only = 1'b0;
    read_error_armed = 1'b0;
    forget_expectations();
    clear_block();
    writes_forbidden = 1'b0;
    issue_line(LineRegion + 40'h7ff0, 1'b1, 2);
    issue_load(LoadAct, act_box(load_base(1), 7, 7, 7, 10, 3, 1, 1'b1));
    wait_all(100000);
    end_test();
  endtask

  task automatic test_write_error();
    begin_test("write_error_drain");
    bus_default();
    error_count = 0;
    issue_store(store_box(16, 16, 16, 200, 2, 1, 8));
    issue_store(store_box(3, 3, 7, 40, 1, 1, 0));
    wait_cycles(60);
    inject_write_error = 1'b1;
    for (int n = 0; n < 20000 && error_count == 0; n++) @(posedge clk);
    if (error_count != 1) fail("no write error reported");
    if (!error_was_write) fail("write error reported as a read error");
    writes_forbidden = 1'b1;
    wait_idle(20000);
    forget_expectations();
    clear_block();
    writes_forbidden = 1'b0;
    issue_store(store_box(9, 2, 9, 30, 2, 1, 5));
    wait_all(100000);
    end_test();
  endtask

  task automatic test_abort();
    int unsigned n;
    begin_test("abort_16_reads");
    bus_default();
    error_count = 0;
    lat_min = 400;
    lat_max = 400;
    ready_percent = 100;
    ids_out_max = 0;
    fork
      issue_load(LoadAct, act_box(load_base(1), 16, 16, 64, 24, 6, 1, 1'b0));
      for (int i = 0; i < 6; i++) issue_line(LineRegion + (longint'(i) << 12), 1'b1, 20 + i);
    join_none
    n = 0;
    while (ids_out < Ids && n < 3000) begin
      @(posedge clk);
      n++;
    end
    if (ids_out != Ids) fail($sformatf("only %0d reads outstanding", ids_out));
    cmd_all_abort <= 1'b1;
    @(posedge clk);
    @(negedge clk);
    writes_forbidden = 1'b1;
    disable fork;
    for (int c = 0; c < LoadClasses; c++) load_valid_class[c] <= 1'b0;
    line_valid <= 1'b0;
    wait_idle(20000);
    if (error_count != 0) fail("abort reported an error");
    cmd_all_abort <= 1'b0;
    forget_expectations();
    clear_block();
    writes_forbidden = 1'b0;
    bus_default();
    issue_load(LoadAct, act_box(load_base(1), 5, 5, 9, 10, 3, 1, 1'b1));
    issue_line(LineRegion + 40'hff0, 1'b1, 3);
    wait_all(100000);
    end_test();
  endtask

  task automatic test_reset_traffic();
    begin_test("reset_mid_traffic");
    bus_default();
    fork
      begin
        fork
          random_traffic(6, 4, 20);
        join_none
        wait_cycles(urange(300, 900));
        disable fork;
      end
    join
    @(negedge clk);
    rst_n = 1'b0;
    desc_valid <= 1'b0;
    for (int c = 0; c < LoadClasses; c++) load_valid_class[c] <= 1'b0;
    store_valid <= 1'b0;
    line_valid  <= 1'b0;
    repeat (3) begin
      @(posedge clk);
      check_reset_outputs("in reset");
    end
    forget_expectations();
    mem.reset();
    @(negedge clk);
    rst_n = 1'b1;
    // a load already offered in the first cycle after reset
    fork
      issue_load(LoadPof, linear_box(DstPar, load_base(1), 11, 4, 11, 16, 1, 0, 1'b0));
      begin
        @(posedge clk);
        if (rready || bready || arvalid || awvalid || wvalid) begin
          fail("bus port active before the first clock after reset");
        end
      end
    join
    issue_store(store_box(6, 6, 6, 20, 1, 1, 3));
    wait_all(100000);
    end_test();
  endtask

  task automatic test_random(int unsigned rounds);
    begin_test("random_mix");
    for (int r = 0; r < rounds; r++) begin
      lat_min = urange(20, 100);
      lat_max = urange(lat_min, 400);
      ready_percent = urange(30, 100);
      valid_percent = urange(30, 100);
      random_traffic(6, 4, 30);
    end
    wait_all(1000000);
    end_test();
  endtask

  // one beat per cycle once the bus keeps up
  task automatic measure_load(string what, kb_load_t ld, int unsigned beats);
    longint unsigned start;
    longint unsigned cycles;
    start = cycle;
    issue_load(LoadAct, ld);
    while (loads_open[LoadAct].size() != 0 && cycle < start + 40000) @(posedge clk);
    cycles = cycle - start;
    $display("  %s: %0d beats in %0d cycles", what, beats, cycles);
    if (cycles * 90 > longint'(beats) * 100 + 100 * 100) begin
      fail($sformatf("%s below 90%% of a beat per cycle", what));
    end
  endtask

  task automatic test_throughput();
    kb_load_t ld;
    kb_store_t st;
    longint unsigned start;
    longint unsigned cycles;
    begin_test("throughput");
    lat_min = 20;
    lat_max = 20;
    ready_percent = 100;
    valid_percent = 100;
    wait_idle(10000);
    ld = act_box(40'h05_0000_0000, 16, 16, 16, 64, 64, 1, 1'b0);
    ld.box.stride1 = 1024;
    measure_load("aligned load", ld, 4096);
    ld = act_box(40'h05_0010_0008, 16, 16, 16, 64, 64, 1, 1'b1);
    ld.box.stride1 = 1024;
    measure_load("unaligned load", ld, 4160);
    st = store_box(16, 16, 16, 256, 16, 1, 0);
    st.box.stride1 = 4096;
    start = cycle;
    issue_store(st);
    while (stores_open.size() != 0 && cycle < start + 40000) @(posedge clk);
    cycles = cycle - start;
    $display("  aligned store: 4096 beats in %0d cycles", cycles);
    if (cycles * 90 > 4096 * 100 + 100 * 100) fail("store below 90% of a beat per cycle");
    wait_all(10000);
    end_test();
  endtask

  int unsigned seed;
  string only;

  // +test=NAME runs one test
  function automatic bit selected(string name);
    return (only == "") || (only == name);
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", only)) only = "";
    verbose   = $test$plusargs("verbose");
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed);
    void'(rnd());
    $display("dma: seed %0d", seed);
    passed = 0;
    failed = 0;
    cycle  = 0;
    bus_default();
    read_error_armed = 1'b0;
    read_error_line_only = 1'b0;
    inject_write_error = 1'b0;
    writes_forbidden = 1'b0;
    store_next = StoreRegion;
    reset_block();

    if (selected("reset_idle")) test_reset_idle();
    if (selected("desc_fetch")) test_desc_fetch();
    if (selected("desc_tags")) test_desc_tags();
    if (selected("load_sizes_contiguous")) test_load_sizes(1'b1);
    if (selected("load_sizes_strided")) test_load_sizes(1'b0);
    if (selected("load_page_splits")) test_page_splits();
    if (selected("all_destinations")) test_destinations();
    if (selected("weight_assembly")) test_weights();
    if (selected("weight_half_words")) test_weight_half_words();
    if (selected("zero_counts")) test_zero_counts();
    if (selected("gather_lines")) test_lines();
    if (selected("stores")) test_stores();
    if (selected("read_error_drain")) test_read_error();
    if (selected("line_error_drain")) test_line_error();
    if (selected("write_error_drain")) test_write_error();
    if (selected("abort_16_reads")) test_abort();
    if (selected("reset_mid_traffic")) test_reset_traffic();
    if (selected("throughput")) test_throughput();
    if (selected("random_mix")) test_random(3);

    $display("dma: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
