// Program-order model of fetch, loops, address registers and modes
package loop_model_pkg;
  import nvp_pkg::*;

  typedef struct packed {
    nvp_loop_level_t [NVP_LOOP_LEVELS-1:0] loop;
    logic [NVP_LOOPBUF_W:0] fill;
    logic filling;
    nvp_areg_t [NVP_AREGS-1:0] areg;
    nvp_mode_t mode;
  } state_t;

  // One instruction as it must leave fetch, and what its commit must show
  typedef struct {
    int unsigned cmd;
    nvp_dispatch_t disp;
    logic from_fifo;
    logic push;
    logic [31:0] push_data;
    state_t after;
  } expect_t;

  localparam state_t StateReset = '{
    loop: '0,
    fill: '0,
    filling: 1'b0,
    areg: '0,
    mode: NVP_MODE_RESET
  };

  // Instruction builders
  function automatic nvp_uop_t make_uop(nvp_unit_e unit, logic [4:0] func, int unsigned id);
    nvp_uop_t uop;
    uop = '0;
    uop.unit = unit;
    uop.func = func;
    uop.vs1 = NVP_VREG_W'(id);
    uop.vs2 = NVP_VREG_W'(id >> 5);
    uop.vs3 = NVP_VREG_W'(id >> 10);
    uop.vd = NVP_VREG_W'(id >> 15);
    uop.vector = (unit != NVP_UNIT_CTRL);
    return uop;
  endfunction

  // Circular post-modify, straight from the formula
  function automatic logic [31:0] post_modify(nvp_areg_t areg, logic [31:0] start,
                                              logic [31:0] step, logic circ);
    longint sum;
    longint base;
    longint length;
    sum = longint'(start) + longint'(signed'(step));
    base = longint'(areg.base);
    length = longint'(areg.length);
    if (circ && (sum >= base + length)) begin
      return 32'(sum - length);
    end
    if (circ && (sum < base)) begin
      return 32'(sum + length);
    end
    return 32'(sum);
  endfunction

  class loop_model;
    nvp_uop_t cmds[$];
    bit fetched[$];
    expect_t expected[$];

    int unsigned pc;
    int unsigned body_base;
    int unsigned skip;
    state_t state;

    function new();
      pc = 0;
      body_base = 0;
      skip = 0;
      state = StateReset;
    endfunction

    function void add(nvp_uop_t uop);
      cmds.push_back(uop);
      fetched.push_back(1'b0);
    endfunction

    // Runs the program up to the last command added
    function void run();
      while (pc < cmds.size()) begin
        step();
      end
    endfunction

    function void step();
      expect_t e;
      nvp_uop_t uop;
      logic executes;
      logic in_body;
      int position;
      int unsigned next;
      nvp_areg_t areg;
      int unsigned count;
      int level;

      uop = cmds[pc];
      in_body = state.loop[0].active;
      position = in_body ? int'(pc - body_base) : -1;

      executes = !uop.rejected;
      if (skip > 0) begin
        executes = 1'b0;
        skip--;
      end

      e.cmd = pc;
      e.from_fifo = !fetched[pc];
      fetched[pc] = 1'b1;
      if (!executes) begin
        e.disp.uop = '0;
        e.disp.uop.rejected = uop.rejected;
      end else begin
        e.disp.uop = uop;
      end
      areg = state.areg[e.disp.uop.ar];
      e.disp.mode = state.mode;
      e.disp.addr = areg.addr;
      e.disp.base = areg.base;
      e.disp.length = areg.length;
      e.disp.groups = e.disp.uop.vector ? (NVP_GROUP_W + 1)'((state.mode.vl + 7) / 8) : '0;
      e.disp.last_mask = (state.mode.vl % 8 == 0) ? 8'hff :
                         8'((1 << (state.mode.vl % 8)) - 1);
      e.push = 1'b0;
      e.push_data = '0;

      // Effects
      if (executes && (uop.unit == NVP_UNIT_CTRL)) begin
        case (uop.func)
          NVP_CTRL_LOOP: begin
            count = uop.scalar0[15:0];
            if (count == 0) begin
              skip = uop.imm;
            end else begin
              level = 0;
              while (level < NVP_LOOP_LEVELS && state.loop[level].active) level++;
              if (level >= NVP_LOOP_LEVELS) $fatal(1, "model: fourth loop level in the program");
              if (level == 0) begin
                body_base = pc + 1;
                state.fill = '0;
                state.filling = 1'b1;
                state.loop[0] = '{active: 1'b1, start: '0, last: 6'(uop.imm - 1),
                                  remaining: 16'(count)};
              end else begin
                state.loop[level] = '{
                  active: 1'b1,
                  start: 6'(position + 1),
                  last: 6'(position + int'(uop.imm)),
                  remaining: 16'(count)
                };
              end
            end
          end
          NVP_CTRL_SETVL: state.mode.vl = uop.scalar0[6:0];
          NVP_CTRL_SETMODE: begin
            state.mode = nvp_mode_t'({uop.scalar0[14:7], state.mode.vl});
          end
          NVP_CTRL_SETA: begin
            state.areg[uop.ar].addr = uop.postmod ?
                post_modify(areg, uop.scalar0, uop.scalar1, uop.circ) : uop.scalar0;
          end
          NVP_CTRL_SETAB: begin
            state.areg[uop.ar].base = uop.scalar0;
            state.areg[uop.ar].length = uop.scalar1;
          end
          NVP_CTRL_GETA: begin
            e.push = 1'b1;
            e.push_data = areg.addr;
            if (uop.postmod) begin
              state.areg[uop.ar].addr = post_modify(areg, areg.addr, uop.scalar1, uop.circ);
            end
          end
          NVP_CTRL_RET: begin
            e.push = 1'b1;
            e.push_data = uop.scalar0;
          end
          NVP_CTRL_ADDA: begin
            state.areg[uop.ar].addr = post_modify(areg, areg.addr, uop.scalar1, uop.circ);
          end
          default: ;
        endcase
      end
      if (executes && (uop.unit == NVP_UNIT_LSU) && uop.postmod) begin
        state.areg[uop.ar].addr = post_modify(areg, areg.addr, uop.scalar1, uop.circ);
      end

      // Loop sequencing
      next = pc + 1;
      if (in_body) begin
        if (state.filling && (position + 1 > int'(state.fill))) begin
          state.fill = 7'(position + 1);
        end
        // The first pass is over at the outermost body's last entry, even when
        // an inner level ends there too and branches back
        if (position == int'(state.loop[0].last)) state.filling = 1'b0;
        for (int l = NVP_LOOP_LEVELS - 1; l >= 0; l--) begin
          if (state.loop[l].active) begin
            if (int'(state.loop[l].last) != position) break;
            state.loop[l].remaining--;
            if (state.loop[l].remaining != 0) begin
              next = body_base + state.loop[l].start;
              break;
            end
            state.loop[l].active = 1'b0;
            if (l == 0) state.fill = '0;
          end
        end
      end
      pc = next;

      e.after = state;
      expected.push_back(e);
    endfunction
  endclass

endpackage
