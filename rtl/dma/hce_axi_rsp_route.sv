// hce_axi_rsp_route: response router of the AXI4 manager port (R or B), by ID class.
// Function : the payload (WIDTH bits, the response's ID in its top bits, so its ID class in the
//            top two) passes through a fall-through hold register to the client of its class:
//            index 0 IDC_DATA, 1 IDC_DESC, 2 IDC_SPILL; the reserved class is taken and dropped.
//            The port ready is the flop "hold register empty", so no port input reaches a port
//            output in the same cycle. While drain_i every response is taken and dropped and no
//            client sees it (it belongs to a request issued before an internal reset).
// Latency  : combinational to the client while the hold register is empty; a response its
//            client does not take in its cycle is offered from the register from the next
//            cycle, and the port ready is low until it is taken.
// Handshake: valid/ready on the port and on each client.
module hce_axi_rsp_route
  import hce_pkg::*;
#(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk_i,         // aclk
    input  logic             rst_ni,        // port reset (aresetn), active low
    input  logic             drain_i,       // take and drop every response
    // Port side
    input  logic             port_valid_i,  // response valid (RVALID / BVALID)
    output logic             port_ready_o,  // RREADY / BREADY: hold register empty
    input  logic [WIDTH-1:0] port_data_i,   // response, ID in the top bits
    output logic             hold_o,        // a response waits in the hold register
    // Clients: 0 data, 1 descriptor / completion record, 2 spill
    output logic [      2:0] cl_valid_o,    // response for the client
    input  logic [      2:0] cl_ready_i,    // taken
    output logic [WIDTH-1:0] cl_data_o      // response (shared by the clients)
);

  if (WIDTH < AXI_ID_W) begin : gen_err_width
    $error("hce_axi_rsp_route: WIDTH must hold the response ID");
  end

  logic                      hold_q;
  logic          [WIDTH-1:0] hold_data_q;
  logic                      cur_valid;
  logic                      cur_ready;
  logic          [WIDTH-1:0] cur_data;
  hce_id_class_e             cur_class;

  assign port_ready_o = !hold_q;
  assign cur_valid    = hold_q || port_valid_i;
  assign cur_data     = hold_q ? hold_data_q : port_data_i;
  assign cur_class    = hce_id_class_e'(cur_data[WIDTH-1-:2]);

  always_comb begin
    cl_valid_o = '0;
    cur_ready  = 1'b1;
    if (!drain_i) begin
      case (cur_class)
        IDC_DATA: begin
          cl_valid_o[0] = cur_valid;
          cur_ready     = cl_ready_i[0];
        end
        IDC_DESC: begin
          cl_valid_o[1] = cur_valid;
          cur_ready     = cl_ready_i[1];
        end
        IDC_SPILL: begin
          cl_valid_o[2] = cur_valid;
          cur_ready     = cl_ready_i[2];
        end
        default: cur_ready = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= cur_valid && !cur_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!hold_q && port_valid_i && !cur_ready) begin
      hold_data_q <= port_data_i;
    end
  end

  assign cl_data_o = cur_data;
  assign hold_o    = hold_q;

endmodule
