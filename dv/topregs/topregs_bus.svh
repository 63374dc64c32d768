// AXI4-Lite bus and misc pins of the top, shared by the register tests.

logic [19:0] axil_awaddr;
logic axil_awvalid;
logic axil_awready;
logic [31:0] axil_wdata;
logic [3:0] axil_wstrb;
logic axil_wvalid;
logic axil_wready;
logic [1:0] axil_bresp;
logic axil_bvalid;
logic axil_bready;
logic [19:0] axil_araddr;
logic axil_arvalid;
logic axil_arready;
logic [31:0] axil_rdata;
logic [1:0] axil_rresp;
logic axil_rvalid;
logic axil_rready;
logic irq;
logic pps;
logic [1:0] capture;
int errors;
