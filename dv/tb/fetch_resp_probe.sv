// Fetch request and response probe

module fetch_resp_probe
  import dif_pkg::*;
(
    input logic        rst_ni,
    input logic        req_valid_i,
    input logic        req_ready_i,
    input fetch_req_t  req_i,
    input logic        resp_valid_i,
    input logic        resp_ready_i,
    input fetch_resp_t resp_i
);

  initial dif_model_pkg::fetch_resp_probed = 1'b1;

  always_comb begin
    dif_model_pkg::fetch_req_taken = rst_ni && req_valid_i && req_ready_i;
    dif_model_pkg::fetch_req = req_i;
    dif_model_pkg::fetch_resp_taken = rst_ni && resp_valid_i && resp_ready_i;
    dif_model_pkg::fetch_resp = resp_i;
  end

endmodule

// Bind the probe beside the design, as the decode rate probe is
`default_nettype none
bind tb fetch_resp_probe u_fetch_resp_probe (
    .rst_ni      (dut.u_deliver.rst_ni),
    .req_valid_i (dut.u_fetch.fetch_req_valid_i),
    .req_ready_i (dut.u_fetch.fetch_req_ready_o),
    .req_i       (dut.u_fetch.fetch_req_i),
    .resp_valid_i(dut.u_deliver.fetch_resp_valid_i),
    .resp_ready_i(dut.u_deliver.fetch_resp_ready_o),
    .resp_i      (dut.u_deliver.fetch_resp_i)
);
`default_nettype wire
