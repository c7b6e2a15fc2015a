typedef enum int {
  FAULT_NONE,
  FAULT_TUSER,
  FAULT_RUNT,
  FAULT_OVERSIZE,
  FAULT_KEEP_ZERO,
  FAULT_KEEP_HOLE,
  FAULT_KEEP_SHORT
} fault_e;

typedef enum int {
  SIZES_ANY,
  SIZES_SMALL,
  SIZES_LARGE,
  SIZES_FIXED
} size_mode_e;

class lub_frame;
  rand int size;
  rand bit has_vlan;
  rand bit [2:0] pcp;
  rand bit ecpri;
  rand bit [15:0] flow_id;
  rand fault_e fault;
  rand int idle_beats;
  rand bit [11:0] vid;

  // knobs set by the sequence before randomize
  size_mode_e size_mode;
  int fixed_size;
  int fault_percent;
  int idle_percent;
  int port;
  int bytes_per_beat;

  // built in post_randomize or by build
  int id;
  byte unsigned data[$];
  bit [63:0] keeps[$];
  int idle_after[$];
  bit tuser;
  bit resync;

  // filled in by the driver
  longint first_cycle;
  longint last_cycle;
  int epochs[$];
  bit cut;

  constraint size_c {
    if (fault == FAULT_RUNT) {
      size inside {[1 : 63]};
    } else
    if (fault == FAULT_OVERSIZE) {
      size inside {[9217 : 9400]};
    } else
    if (size_mode == SIZES_FIXED) {
      size == fixed_size;
    } else
    if (size_mode == SIZES_SMALL) {
      size dist {
        64 := 20,
        65 := 5,
        127 := 5,
        128 := 5,
        129 := 20,
        [66 : 300] :/ 45
      };
    } else
    if (size_mode == SIZES_LARGE) {
      size dist {
        9216 := 30,
        9215 := 5,
        [4000 : 9214] :/ 65
      };
    } else {
      size dist {
        64 := 8,
        65 := 3,
        127 := 3,
        128 := 3,
        129 := 12,
        256 := 3,
        257 := 3,
        1518 := 3,
        9216 := 6,
        9215 := 2,
        [66 : 512] :/ 24,
        [513 : 9214] :/ 30
      };
    }
  }

  constraint fault_c {
    if (fault_percent == 0) {
      fault == FAULT_NONE;
    } else {
      fault dist {
        FAULT_NONE := 100 - fault_percent,
        FAULT_TUSER := (fault_percent + 5) / 6,
        FAULT_RUNT := (fault_percent + 5) / 6,
        FAULT_OVERSIZE := (fault_percent + 5) / 6,
        FAULT_KEEP_ZERO := (fault_percent + 5) / 6,
        FAULT_KEEP_HOLE := (fault_percent + 5) / 6,
        FAULT_KEEP_SHORT := (fault_percent + 5) / 6
      };
    }
  }

  constraint idle_c {
    idle_beats inside {[0 : 4]};
    idle_percent == 0 -> idle_beats == 0;
  }

  function new();
    size_mode = SIZES_ANY;
    fixed_size = 64;
    fault_percent = 0;
    idle_percent = 0;
    bytes_per_beat = 8;
  endfunction

  function void post_randomize();
    if (idle_percent > 0 && $urandom_range(99) >= idle_percent) idle_beats = 0;
    build();
  endfunction

  // bytes and beats of the frame
  function void build();
    int header_end;
    int beats;
    int last_bytes;
    bit [31:0] state;
    id = next_frame_id();
    data.delete();
    for (int i = 0; i < 6; i++) data.push_back(i == 0 ? 8'h02 : 8'h00);
    data.push_back(8'h02);
    data.push_back(8'(port));
    data.push_back(id[31:24]);
    data.push_back(id[23:16]);
    data.push_back(id[15:8]);
    data.push_back(id[7:0]);
    if (has_vlan) begin
      data.push_back(8'h81);
      data.push_back(8'h00);
      data.push_back({pcp, 1'b0, vid[11:8]});
      data.push_back(vid[7:0]);
    end
    if (ecpri) begin
      data.push_back(8'hAE);
      data.push_back(8'hFE);
    end else begin
      data.push_back(8'h08);
      data.push_back(8'h00);
    end
    header_end = data.size();
    data.push_back(8'h10);
    data.push_back(8'h00);
    data.push_back(8'h00);
    data.push_back(8'h00);
    data.push_back(flow_id[15:8]);
    data.push_back(flow_id[7:0]);
    state = id * 32'h9E37_79B9 + 32'h1234_5678;
    while (data.size() < size) begin
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      data.push_back(state[7:0]);
    end
    while (data.size() > size) void'(data.pop_back());

    // beats with their byte enables
    beats = (size + bytes_per_beat - 1) / bytes_per_beat;
    last_bytes = size - (beats - 1) * bytes_per_beat;
    keeps.delete();
    idle_after.delete();
    for (int b = 0; b < beats; b++) begin
      keeps.push_back(
          b == beats - 1 ? ((64'd1 << last_bytes) - 1) : ((64'd1 << bytes_per_beat) - 1));
      idle_after.push_back(0);
    end
    if (idle_beats > 0 && beats > 1) idle_after[$urandom_range(beats-2)] = idle_beats;
    tuser = fault == FAULT_TUSER;
    case (fault)
      FAULT_KEEP_ZERO: keeps[$urandom_range(beats-1)] = '0;
      FAULT_KEEP_HOLE: begin
        if (last_bytes >= 3) keeps[beats-1][1] = 1'b0;
        else keeps[beats-1] = 64'h5;
      end
      FAULT_KEEP_SHORT: begin
        if (beats > 1) keeps[0] = keeps[0] >> 1;
        else keeps[0] = 64'h2;
      end
      default: ;
    endcase
  endfunction

  // the bytes the port presents, as the model sees them
  function void presented(ref byte unsigned bytes[$]);
    int position;
    bytes.delete();
    position = 0;
    foreach (keeps[b]) begin
      for (int i = 0; i < bytes_per_beat; i++) begin
        if (keeps[b][i]) bytes.push_back(position + i < data.size() ? data[position+i] : 8'h00);
      end
      position += bytes_per_beat;
    end
  endfunction

  function int beat_count();
    return keeps.size();
  endfunction

  function string describe();
    return $sformatf(
        "frame %0d port %0d size %0d fault %s has_vlan %0d pcp %0d flow %h",
        id,
        port,
        size,
        fault.name(),
        has_vlan,
        pcp,
        ecpri ? flow_id : 16'hFFFF
    );
  endfunction
endclass

// a frame built from fixed fields, without randomize
function automatic lub_frame make_frame(int port, int size, bit has_vlan, int pcp, bit ecpri,
                                        int flow_id, fault_e fault = FAULT_NONE);
  lub_frame frame;
  frame = new();
  frame.port = port;
  frame.bytes_per_beat = port < 8 ? 8 : 64;
  frame.size = size;
  frame.has_vlan = has_vlan;
  frame.pcp = pcp;
  frame.ecpri = ecpri;
  frame.flow_id = flow_id;
  frame.fault = fault;
  frame.idle_beats = 0;
  frame.vid = 12'h00A;
  frame.build();
  return frame;
endfunction

// the short frame sent after a core reset, which the port discards
function automatic lub_frame make_resync_frame(int port, int size);
  lub_frame frame;
  frame = make_frame(port, size, 1'b0, 0, 1'b0, 0);
  frame.resync = 1'b1;
  return frame;
endfunction
