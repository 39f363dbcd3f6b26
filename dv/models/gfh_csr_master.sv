// Register port master

module gfh_csr_master
  import gfh_pkg::*;
  import gfh_tb_pkg::*;
#(
    parameter int unsigned SEED = 1
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  u64_t                      cycle_i,
    output logic [CSR_ADDR_WIDTH-1:0] csr_awaddr_o,
    output logic                      csr_awvalid_o,
    input  logic                      csr_awready_i,
    output logic [CSR_DATA_WIDTH-1:0] csr_wdata_o,
    output logic [               3:0] csr_wstrb_o,
    output logic                      csr_wvalid_o,
    input  logic                      csr_wready_i,
    input  logic [               1:0] csr_bresp_i,
    input  logic                      csr_bvalid_i,
    output logic                      csr_bready_o,
    output logic [CSR_ADDR_WIDTH-1:0] csr_araddr_o,
    output logic                      csr_arvalid_o,
    input  logic                      csr_arready_i,
    input  logic [CSR_DATA_WIDTH-1:0] csr_rdata_i,
    input  logic [               1:0] csr_rresp_i,
    input  logic                      csr_rvalid_i,
    output logic                      csr_rready_o
);

  typedef struct {
    bit                        write;
    logic [CSR_ADDR_WIDTH-1:0] address;
    logic [CSR_DATA_WIDTH-1:0] data;
    logic [3:0]                strobe;
    logic [1:0]                response;
    u64_t                      issued;
    u64_t                      accepted;
    u64_t                      completed;
  } access_t;

  access_t pending[$];
  access_t done[$];
  int unsigned issued_count = 0;
  int unsigned completed_count = 0;
  int unsigned protocol_errors = 0;
  int unsigned response_delay_percent = 0;

  gfh_random rng = new(SEED);
  bit busy = 1'b0;
  access_t current;
  bit address_taken, data_taken;

  function automatic int unsigned push(bit write, logic [CSR_ADDR_WIDTH-1:0] address,
                                       logic [CSR_DATA_WIDTH-1:0] data, logic [3:0] strobe);
    access_t access;
    access.write = write;
    access.address = address;
    access.data = data;
    access.strobe = strobe;
    access.response = 2'b00;
    pending.push_back(access);
    return issued_count++;
  endfunction

  function automatic void error(string text);
    protocol_errors++;
    if (protocol_errors <= 20) $display("%m: ERROR %s at cycle %0d", text, cycle_i);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_awvalid_o <= 1'b0;
      csr_wvalid_o  <= 1'b0;
      csr_arvalid_o <= 1'b0;
      csr_bready_o  <= 1'b0;
      csr_rready_o  <= 1'b0;
      csr_awaddr_o  <= '0;
      csr_araddr_o  <= '0;
      csr_wdata_o   <= '0;
      csr_wstrb_o   <= '0;
      if (busy) begin
        current.response = 2'b11;
        done.push_back(current);
        completed_count++;
      end
      busy = 1'b0;
    end else begin
      if (csr_bvalid_i && !(busy && current.write && address_taken && data_taken))
        error("write response without a write");
      if (csr_rvalid_i && !(busy && !current.write && address_taken))
        error("read response without a read");

      // Track the handshakes of the access in flight
      if (csr_awvalid_o && csr_awready_i) begin
        address_taken = 1'b1;
        csr_awvalid_o <= 1'b0;
      end
      if (csr_wvalid_o && csr_wready_i) begin
        data_taken = 1'b1;
        csr_wvalid_o <= 1'b0;
      end
      if (csr_arvalid_o && csr_arready_i) begin
        address_taken = 1'b1;
        csr_arvalid_o <= 1'b0;
      end
      if (busy && current.accepted == '1 && address_taken && (data_taken || !current.write))
        current.accepted = cycle_i;
      if (busy && current.write && csr_bvalid_i && csr_bready_o) begin
        current.response  = csr_bresp_i;
        current.completed = cycle_i;
        done.push_back(current);
        completed_count++;
        busy = 1'b0;
      end
      if (busy && !current.write && csr_rvalid_i && csr_rready_o) begin
        current.response = csr_rresp_i;
        current.data = csr_rdata_i;
        current.completed = cycle_i;
        done.push_back(current);
        completed_count++;
        busy = 1'b0;
      end

      // Start the next access
      if (!busy && pending.size() != 0) begin
        current = pending.pop_front();
        current.issued = cycle_i;
        current.accepted = '1;
        busy = 1'b1;
        address_taken = 1'b0;
        data_taken = 1'b0;
        if (current.write) begin
          csr_awaddr_o  <= current.address;
          csr_awvalid_o <= 1'b1;
          csr_wdata_o   <= current.data;
          csr_wstrb_o   <= current.strobe;
          csr_wvalid_o  <= 1'b1;
        end else begin
          csr_araddr_o  <= current.address;
          csr_arvalid_o <= 1'b1;
        end
      end
      csr_bready_o <= !rng.chance(response_delay_percent);
      csr_rready_o <= !rng.chance(response_delay_percent);
    end
  end

endmodule
