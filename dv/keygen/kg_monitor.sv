module kg_monitor #(
    parameter int unsigned NumParts = 1
) (
    input logic clk_i,
    input logic rst_ni
);

  import srg_keygen_pkg::*;

  longint unsigned cycle = 0;
  longint unsigned start[NumParts];
  longint unsigned in_exec[NumParts];  // executor steps of the context
  longint unsigned out[NumParts];  // a sub-job with the scheduler or on a core
  longint unsigned used[NumParts];  // core cycles the sub-jobs reported
  int candidates[NumParts];
  int yields[NumParts];
  logic active_q[NumParts];

  always @(posedge clk_i) begin
    cycle++;
    if (rst_ni) begin
      for (int part = 0; part < NumParts; part++) begin
        logic active;
        active = srg_keygen.context_q[part].active;
        if (active && !active_q[part]) begin
          start[part] = cycle;
          in_exec[part] = 0;
          out[part] = 0;
          used[part] = 0;
          candidates[part] = 0;
          yields[part] = 0;
        end
        if (active) begin
          if (srg_keygen.exec_busy && int'(srg_keygen.exec_part_q) == part) in_exec[part]++;
          if (srg_keygen.context_q[part].out) out[part]++;
        end
        if (srg_keygen.exec_done && int'(srg_keygen.exec_part_q) == part &&
            srg_keygen.u_exec.ticket_q.step == STEP_DRAW) begin
          if (srg_keygen.exec_outcome == OUT_YIELD) yields[part]++;
          else candidates[part]++;
        end
        if (srg_keygen.sub_end_valid_i && int'(srg_keygen.sub_end_i.part) == part)
          used[part] += longint'(srg_keygen.sub_end_i.used);
        if (!active && active_q[part] && srg_keygen.context_q[part].rsa)
          $display("keygen monitor: partition %0d RSA-%0d: %0d cycles, %0d with a sub-job out (%0d on cores), %0d in executor steps, %0d candidates drawn, %0d yields",
                   part, srg_keygen.context_q[part].size_bits, cycle - start[part], out[part],
                   used[part], in_exec[part], candidates[part], yields[part]);
        active_q[part] = active;
      end
    end else begin
      for (int part = 0; part < NumParts; part++) active_q[part] = 1'b0;
    end
  end

endmodule

bind srg_keygen kg_monitor #(.NumParts(CFG.num_partitions)) u_kg_monitor (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
