// Register offsets of a port's gate engine, as specified

localparam int CONTROL = 'h00;
localparam int ADMIN_GATES = 'h04;
localparam int ADMIN_LENGTH = 'h08;
localparam int ADMIN_BASE_NS = 'h0c;
localparam int ADMIN_BASE_SEC_LO = 'h10;
localparam int ADMIN_BASE_SEC_HI = 'h14;
localparam int ADMIN_CYCLE = 'h18;
localparam int ADMIN_EXTENSION = 'h1c;
localparam int HOLD_ADVANCE = 'h20;
localparam int CONFIG_CHANGE = 'h24;
localparam int STATUS = 'h28;
localparam int CHANGE_NS = 'h2c;
localparam int CHANGE_SEC_LO = 'h30;
localparam int CHANGE_ERROR = 'h38;
localparam int TICK = 'h3c;
localparam int OPER_GATES = 'h40;
localparam int OPER_LENGTH = 'h44;
localparam int OPER_BASE_NS = 'h48;
localparam int OPER_CYCLE = 'h54;
