// the table's insert request and the node commands are not seen at the ports
always @(posedge clk_i) begin
  if (rst_ni) begin
    automatic int unsigned at = int'(u_dut.u_rtree.frame_o.period) - int'(u_dut.u_rtree.frame_o.down);
    automatic int unsigned period = int'(u_dut.u_rtree.frame_o.period);
    if (u_dut.u_rtree.u_node.insert_i && at == period - 8) node_odd_inserts[port_cycle] = 1;
    if (u_dut.u_rtree.node_cmd_valid_i && u_dut.u_rtree.node_cmd_ready_o &&
        u_dut.u_rtree.node_cmd_i.op == NODE_SET_FILLED) begin
      node_odd_fills++;
      if (at + 14 > period) node_odd_tail.push_back(port_cycle + period - 8 - at);
    end
    if (node_odd_walking && u_dut.u_rtree.node_cmd_valid_i && u_dut.u_rtree.node_cmd_ready_o &&
        u_dut.u_rtree.node_cmd_i.op == NODE_REMOVE) begin
      node_odd_removals++;
    end
  end
end
