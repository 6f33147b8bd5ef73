// Access shapes, lane steps and slot pairing shared by the ev_xform modules
package ev_xform_pkg;

  localparam int unsigned Slots = ev_pkg::AccessSlots;
  localparam int unsigned MaxSteps = ev_pkg::MaxPassLayers;
  localparam int unsigned StepWidth = 2;

  typedef enum logic [2:0] {
    ShapeThree   = 3'd0,  // 8 rows: pass bits L, L+1, L+2
    ShapeTwo     = 3'd1,  // 8 rows: pass bits L, L+1 and row bit L-1
    ShapeTwoZero = 3'd2,  // 4 rows x 2 column blocks (column bit c+2)
    ShapeOne     = 3'd3,  // 2 rows x 4 column blocks
    ShapeCopy    = 3'd4   // 1 row x 8 adjacent column blocks
  } shape_e;

  typedef enum logic [2:0] {
    LaneForward = 3'd0,
    LaneInverse = 3'd1,
    LaneXor     = 3'd2,
    LaneScaleA  = 3'd3,
    LaneScaleB  = 3'd4,
    LaneAccumA  = 3'd5,  // a + w d, b
    LaneAccumB  = 3'd6   // a, b + w d
  } lane_op_e;

  // A group's read leaves this many cycles after the group leaves the address generator, late
  // enough for its factors to arrive one cycle before its data
  function automatic int read_age(int read_latency, int twid_latency, int scale_latency);
    int age;
    age = 1;
    if (twid_latency + 2 - read_latency > age) age = twid_latency + 2 - read_latency;
    if (scale_latency + 2 - read_latency > age) age = scale_latency + 2 - read_latency;
    return age;
  endfunction

  function automatic shape_e shape_of(logic [1:0] num_layers, logic [3:0] first_layer);
    case (num_layers)
      2'd3: return ShapeThree;
      2'd2: return (first_layer == 4'd0) ? ShapeTwoZero : ShapeTwo;
      2'd1: return ShapeOne;
      default: return ShapeCopy;
    endcase
  endfunction

  // Lane steps per access: one per layer, two for scale (a side, then b side)
  function automatic logic [StepWidth-1:0] steps_of(ev_pkg::xf_mode_e mode, logic [1:0] num_layers);
    return (mode == ev_pkg::XfScale) ? StepWidth'(2) : num_layers;
  endfunction

  // Slot bit paired by a step: forward descends, inverse and XOR ascend, scale stays on bit 0
  function automatic logic [StepWidth-1:0] step_pairing(
      ev_pkg::xf_mode_e mode, logic [1:0] num_layers, logic [StepWidth-1:0] step);
    case (mode)
      ev_pkg::XfForward: return num_layers - 2'd1 - step;
      ev_pkg::XfScale: return '0;
      default: return step;
    endcase
  endfunction

  // Side a of pair u at pairing bit k is u with a zero inserted at bit k
  function automatic int unsigned slot_a(int unsigned pair, int unsigned bit_index);
    int unsigned low;
    low = pair & ((1 << bit_index) - 1);
    return ((pair >> bit_index) << (bit_index + 1)) | low;
  endfunction

  function automatic int unsigned slot_b(int unsigned pair, int unsigned bit_index);
    return slot_a(pair, bit_index) | (1 << bit_index);
  endfunction

  // Pair of slot q at pairing bit k is q without bit k
  function automatic int unsigned pair_of(int unsigned slot, int unsigned bit_index);
    int unsigned low;
    low = slot & ((1 << bit_index) - 1);
    return ((slot >> (bit_index + 1)) << bit_index) | low;
  endfunction

  // Residue of a layer index modulo 3, as a table
  function automatic logic [1:0] layer_mod3(logic [3:0] layer);
    case (layer)
      4'd0, 4'd3, 4'd6, 4'd9, 4'd12, 4'd15: return 2'd0;
      4'd1, 4'd4, 4'd7, 4'd10, 4'd13: return 2'd1;
      default: return 2'd2;
    endcase
  endfunction

  // Column block bits of the one-layer shape: slot bit 1 goes to block bit (L + 1) mod 3 and
  // slot bit 2 to block bit (L + 2) mod 3
  function automatic logic [1:0] one_layer_low(logic [3:0] first_layer);
    case (layer_mod3(
        first_layer
    ))
      2'd0: return 2'd1;
      2'd1: return 2'd2;
      default: return 2'd0;
    endcase
  endfunction

  function automatic logic [1:0] one_layer_high(logic [3:0] first_layer);
    case (layer_mod3(
        first_layer
    ))
      2'd0: return 2'd2;
      2'd1: return 2'd0;
      default: return 2'd1;
    endcase
  endfunction

endpackage
