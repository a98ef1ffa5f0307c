// Reduction tests of the checks that poison a chunk

  // Contributions with a wrong checksum: staged, counted, and their chunks sent poisoned. The
  // bad chunks fall on rank 0, on two ranks of one chunk, on the first chunk and on the last
  // chunk of a context, in each format, and the INT32 sum context also has the result checksum.
  task automatic test_red_bad_checksum();
    lmg_red_ctx_cfg list[$];
    int bad_ctx[5];
    int bad_chunk[5];
    int bad_rank[5];
    int bad_chunks;
    int irq_status_reg;
    logic [31:0] value;
    longint results;

    set_channels(16, 0, 1'b0);
    red_bring_up();

    // Set up one four-rank context per format
    for (int f = 0; f < 3; f++) begin
      lmg_red_ctx_cfg one[$];
      red_contexts(1, 4, 4, 4, 8, f, f == 1 ? int'(OpMax) : int'(OpSum), '1, one);
      one[0].id = f;
      for (int p = 0; p < NumPorts; p++) one[0].slot_base[p] = 4 * f;
      list.push_back(one[0]);
    end

    // Corrupt the checksum of these contributions (context, chunk, rank)
    bad_ctx = '{0, 1, 1, 2, 2};
    bad_chunk = '{2, 5, 5, 0, 7};
    bad_rank = '{0, 1, 3, 3, 2};
    bad_chunks = 4;
    foreach (bad_ctx[i]) red.bad_checksum[red.key(bad_ctx[i], bad_chunk[i], bad_rank[i])] = 1'b1;
    lmg_tb_log::info($sformatf("red_bad_checksum: %0d contributions with a bad checksum in %0d chunks",
                               $size(bad_ctx), bad_chunks));

    red_program(list, '1);
    wait_drain(100000);

    // Every port saw each bad chunk poisoned and every other chunk correct
    results = total_chunks(list);
    lmg_tb_log::info($sformatf("red_bad_checksum: %0d results checked, %0d of them poisoned",
                               red.results_checked, red.poisoned_checked));
    if (red.poisoned_checked != longint'(bad_chunks * NumPorts)) begin
      lmg_tb_log::fail($sformatf("red_bad_checksum: %0d poisoned results seen, expected %0d",
                                 red.poisoned_checked, bad_chunks * NumPorts));
    end
    if (red.results_checked != results * NumPorts) begin
      lmg_tb_log::fail($sformatf("red_bad_checksum: %0d results seen, expected %0d",
                                 red.results_checked, results * NumPorts));
    end

    // Engine counters and interrupt status
    reg_expect(TileB, RedBase + RegRedResults, 32'(results));
    reg_expect(TileB, RedBase + RegRedPoisoned, 32'(bad_chunks));
    reg_expect(TileB, RedBase + RegRedChecksums, 32'($size(bad_ctx)));
    reg_expect(TileB, RedBase + RegRedResidues, 0);
    reg_expect(TileB, RedBase + RegRedDiscards, 0);
    irq_status_reg = RedBase + 'h024;
    reg_expect(TileB, irq_status_reg, 32'h1A, 32'h1F);

    // Nothing was discarded, and every credit came back to the contributors
    for (int p = 0; p < NumPorts; p++) begin
      read_counter(TileB, p, CntVc2Discard, value);
      if (value != 0) lmg_tb_log::fail($sformatf("red_bad_checksum: port %0d vc2_discard %0d", p, value));
      foreach (list[i]) begin
        if (accel[p].credit[list[i].id] != list[i].slot_count[p]) begin
          lmg_tb_log::fail($sformatf("red_bad_checksum: port %0d context %0d holds %0d credits of %0d",
                                     p, list[i].id, accel[p].credit[list[i].id], list[i].slot_count[p]));
        end
      end
    end
    finish_test();
  endtask
