// TRACE
bit trace;

always @(posedge clk) begin
  if (trace && rst_n) begin
    if (ready_valid) $display("%0d ready conn %0d entry %0d", cycle, ready_conn, ready_entry);
    if (work_valid) $display("%0d work %0d", cycle, work_conn);
    if (idle_valid) $display("%0d idle %0d", cycle, idle_conn);
    if (block_valid) $display("%0d block %0d %0d", cycle, block_conn, block);
    if (job_valid && job_ready) $display("%0d job %0d %0d", cycle, job_conn, job_bytes);
    if (done_valid)
      $display("%0d done %0d max %0d used %0d", cycle, done_conn, done_max, done_used);
    if (u_build.u_plan.o_piece_we)
      $display(
          "%0d piece conn %0d slot %0d op %0d entry %0d kind %0d bytes %0d from %0d to %0d",
          cycle,
          u_build.u_plan.p_conn_r,
          u_build.u_plan.p_slot_r,
          u_build.u_plan.piece.op,
          u_build.u_plan.piece.entry,
          u_build.u_plan.piece.kind,
          u_build.u_plan.bytes,
          u_build.u_plan.piece.from,
          u_build.u_plan.piece.to
      );
    if (rvalid)
      $display(
          "%0d r id %0d last %0d ready %0d busy %0d",
          cycle,
          rid,
          rlast,
          rready,
          u_build.u_read.busy_r[rid-4]
      );
    if (u_build.u_plan.load)
      $display(
          "%0d load conn %0d event %0d pos %0d active %0d bypass %0d fresh %0d hit %0d",
          cycle,
          u_build.u_plan.f_conn_r,
          u_build.u_plan.f_event_r,
          u_build.u_plan.load_state.pos,
          u_build.u_plan.load_state.active,
          u_build.u_plan.p_done && u_build.u_plan.p_conn_r == u_build.u_plan.f_conn_r,
          u_build.u_plan.f_fresh_r,
          u_build.u_plan.wb_hit_r
      );
    if (u_build.u_plan.wb_valid)
      $display(
          "%0d wb conn %0d pos %0d active %0d",
          cycle,
          u_build.u_plan.wb_conn,
          u_build.u_plan.wb_state.pos,
          u_build.u_plan.wb_state.active
      );
    if (u_build.u_plan.f_take) $display("%0d ftake conn %0d", cycle, u_build.u_plan.f_in_conn);
    if (arvalid && arready) $display("%0d ar id %0d addr %h len %0d", cycle, arid, araddr, arlen);
    if (u_build.u_emit.o_pick_take) $display("%0d pick %0d", cycle, u_build.u_emit.i_pick_slot);
    if (tx_tvalid && tx_tready)
      $display(
          "%0d tx conn %0d keep %h last %0d data %h",
          cycle,
          tx_tuser.conn,
          tx_tkeep,
          tx_tlast,
          tx_tdata
      );
    if (u_build.chunk_valid)
      $display(
          "%0d chunk conn %0d lo %0d n %0d lane %0d end %0d region %0d %0d-%0d s%0d c%0d",
          cycle,
          u_build.chunk_conn,
          u_build.chunk.lo,
          u_build.chunk.n,
          u_build.chunk.lane,
          u_build.chunk.seg_end,
          u_build.chunk_region.valid,
          u_build.chunk_region.lo,
          u_build.chunk_region.hi,
          u_build.chunk_region.seed,
          u_build.chunk_region.close
      );
  end
end

// PROBE
always @(posedge clk) begin
  if ($test$plusargs("probe") && cycle > 4500 && cycle < 4600) begin
    $display(
        "%0d txv %0d issue %0d pv %0d room %0d pick %0d rd %0d pfifo %0d jobs %b rv %0d ar %0d",
        cycle, tx_tvalid, u_build.u_emit.issue, u_build.u_emit.piece_valid, u_build.u_emit.i_room,
        u_build.u_emit.i_pick_valid, u_build.u_emit.reader_active_r, u_build.u_emit.piece_count,
        u_build.u_jobs.valid_r & u_build.u_jobs.planned_r, rvalid && rready, arvalid);
  end
end
