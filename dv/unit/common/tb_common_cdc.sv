// tb_common_cdc: requests across jice_hs_cdc between two asynchronous clocks.
// The source offers random request words (back to back or with gaps), holding each until it
// is accepted (src_req_i high with src_busy_o low). The destination answers every dst_req_o
// after a random delay (zero: in the same cycle) with a response computed from the request
// word. Checks: the destination sees every request word once and in order, no dst_req_o
// while one is pending, one src_done_o per request with the response of that request, and
// src_rsp_data_o held until the next src_done_o.
module tb_common_cdc #(
    parameter string       NAME  = "cdc",
    parameter int unsigned REQ_W = 40,
    parameter int unsigned RSP_W = 33
) (
    input logic src_clk_i,
    input logic src_rst_ni,
    input logic dst_clk_i,
    input logic dst_rst_ni,
    input logic run_i,
    input int unsigned reqs_i,  // requests to send
    input int unsigned gap_rate_i,  // percent of source cycles without a new request
    output logic done_o,
    // DUT, source side
    output logic src_req_o,
    output logic [REQ_W-1:0] src_req_data_o,
    input logic src_busy_i,
    input logic src_done_i,
    input logic [RSP_W-1:0] src_rsp_data_i,
    // DUT, destination side
    input logic dst_req_i,
    input logic [REQ_W-1:0] dst_req_data_i,
    output logic dst_ack_o,
    output logic [RSP_W-1:0] dst_rsp_data_o
);

  logic [REQ_W-1:0] sent[$];  // accepted by the source, not yet seen at the destination
  logic [REQ_W-1:0] served[$];  // served by the destination, response not yet back
  int unsigned accepted;
  int unsigned seen;
  int unsigned answered;
  int unsigned delay;
  bit pending;
  logic [REQ_W-1:0] pend_data;
  logic [RSP_W-1:0] last_rsp;
  bit have_rsp;
  logic [RSP_W-1:0] noise;

  function automatic logic [RSP_W-1:0] response(logic [REQ_W-1:0] req);
    return RSP_W'(req * 3 + 1) ^ {RSP_W{1'b1}};
  endfunction

  function automatic logic [REQ_W-1:0] rand_word();
    return REQ_W'({$urandom(), $urandom()});
  endfunction

  // A zero delay answers combinationally in the dst_req_o cycle.
  assign dst_ack_o      = (dst_req_i && (delay == 0)) || (pending && (delay == 1));
  // The response word is valid only in the dst_ack_o cycle: other cycles carry noise.
  assign dst_rsp_data_o = dst_ack_o ? response(dst_req_i ? dst_req_data_i : pend_data) : noise;

  initial begin
    done_o         = 1'b0;
    src_req_o      = 1'b0;
    src_req_data_o = '0;
    accepted       = 0;
    seen           = 0;
    answered       = 0;
    delay          = $urandom_range(3);
    pending        = 1'b0;
    pend_data      = '0;
    have_rsp       = 1'b0;
    last_rsp       = '0;
    noise          = '0;
  end

  // Source domain.
  always @(posedge src_clk_i) begin
    if (src_rst_ni && run_i && !done_o) begin
      bit acc;
      acc = src_req_o && !src_busy_i;
      if (acc) begin
        sent.push_back(src_req_data_o);
        accepted++;
      end
      if (src_done_i) begin
        if (served.size() == 0) begin
          $error("%s: src_done_o without a served request", NAME);
        end else begin
          if (src_rsp_data_i !== response(served[0])) begin
            $error("%s: response %h, expected %h", NAME, src_rsp_data_i, response(served[0]));
          end
          void'(served.pop_front());
        end
        answered++;
        last_rsp = src_rsp_data_i;
        have_rsp = 1'b1;
      end else if (have_rsp && (src_rsp_data_i !== last_rsp)) begin
        $error("%s: src_rsp_data_o changed without src_done_o", NAME);
      end
      if (!src_req_o || acc) begin
        src_req_o      <= (accepted < reqs_i) && ($urandom_range(99) >= gap_rate_i);
        src_req_data_o <= rand_word();
      end
      if ((answered == reqs_i) && !src_busy_i) begin
        done_o <= 1'b1;
        $display("%s: %0d requests sent, seen and answered", NAME, answered);
        if ((seen != reqs_i) || (accepted != reqs_i)) begin
          $error("%s: %0d accepted, %0d seen at the destination", NAME, accepted, seen);
        end
      end
    end
  end

  // Destination domain.
  always @(posedge dst_clk_i) begin
    noise <= RSP_W'({$urandom(), $urandom()});
    if (dst_rst_ni && run_i && !done_o) begin
      if (dst_req_i) begin
        if (pending) begin
          $error("%s: dst_req_o while a request is pending", NAME);
        end
        if (sent.size() == 0) begin
          $error("%s: dst_req_o without a request sent", NAME);
        end else begin
          if (dst_req_data_i !== sent[0]) begin
            $error("%s: request word %h, expected %h", NAME, dst_req_data_i, sent[0]);
          end
          void'(sent.pop_front());
        end
        seen++;
        pend_data = dst_req_data_i;
      end
      if (dst_ack_o) begin
        served.push_back(pend_data);
        pending = 1'b0;
        delay   = $urandom_range(3);
      end else if (dst_req_i) begin
        pending = 1'b1;
      end else if (pending) begin
        delay--;
      end
      if (pending && (dst_req_data_i !== pend_data)) begin
        $error("%s: dst_req_data_o changed while the request is pending", NAME);
      end
    end
  end

endmodule : tb_common_cdc
