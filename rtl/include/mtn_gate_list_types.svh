// Gate list records, declared in each module that includes them, to follow its widths.

typedef struct packed {
  logic [31:0]        interval;
  logic [EXTRA_W-1:0] extra;
  logic [N_GATES-1:0] gates;
} admin_entry_t;

typedef struct packed {
  logic               explicit_level;
  logic               level;
  logic [31:0]        offset;
  logic [31:0]        interval;
  logic [EXTRA_W-1:0] extra;
  logic [N_GATES-1:0] gates;
} entry_t;

// One list as it was taken from the admin values
typedef struct packed {
  gate_time_t          base;
  gate_time_t          origin;       // change time, a cycle boundary of the list
  logic [31:0]         cycle;
  logic [31:0]         extension;
  logic [32:0]         span;         // cycle plus extension
  logic [LENGTH_W-1:0] length;
  logic [LENGTH_W-1:0] in_cycle;     // entries that start inside the cycle
  logic [N_GATES-1:0]  always_open;
  logic                wrap;         // hold level at the cycle end
  logic [31:0]         factor;       // 10^9 mod cycle
} slot_t;
