`include "fmp_defs.vh"

module fmp_train_ucode (
    input wire [`FMP_UC_ADDR_W-1:0] addr,
    output wire [`FMP_UC_W-1:0] instr,
    input wire [`FMP_UC_ADDR_W-1:0] addr_ahead,
    output wire [`FMP_UC_W-1:0] instr_ahead,

    input wire [`FMP_TRAIN_PROG_W-1:0] prog_select,
    output reg prog_valid,
    output reg [`FMP_UC_ADDR_W-1:0] prog_entry,
    output reg [`FMP_UC_ADDR_W-1:0] prog_restore,
    output reg [`FMP_UC_ADDR_W-1:0] prog_tail,
    output reg [`FMP_SLOT_W-1:0] prog_slot,
    output reg prog_two_d,
    output reg prog_vref_beat,
    output reg prog_vref_dram,
    output reg prog_restore_two,
    output reg prog_ca,
    output wire [`FMP_UC_ADDR_W-1:0] refuse_entry
);

  localparam AW = `FMP_UC_ADDR_W;

  localparam [3:0] SAVE = `FMP_UOP_SAVE;
  localparam [3:0] FIT = `FMP_UOP_FIT;
  localparam [3:0] VSTART = `FMP_UOP_VSTART;
  localparam [3:0] DSTART = `FMP_UOP_DSTART;
  localparam [3:0] BEAT = `FMP_UOP_BEAT;
  localparam [3:0] PLAY = `FMP_UOP_PLAY;
  localparam [3:0] FOLD = `FMP_UOP_FOLD;
  localparam [3:0] PICK = `FMP_UOP_PICK;
  localparam [3:0] ENDWIN = `FMP_UOP_ENDWIN;
  localparam [3:0] WRITE = `FMP_UOP_WRITE;
  localparam [3:0] STORE = `FMP_UOP_STORE;
  localparam [3:0] DONE = `FMP_UOP_DONE;

  localparam [1:0] RD = `FMP_GROUP_RD;
  localparam [1:0] WR = `FMP_GROUP_WR;
  localparam [1:0] BY = `FMP_GROUP_BYTE;
  localparam [1:0] CA = `FMP_GROUP_CA;

  localparam [8:0] ALL = 9'h1ff;
  localparam [8:0] WRLVL = 9'h001 << `FMP_BYTE_WRLVL;
  localparam [8:0] RGATE = 9'h001 << `FMP_BYTE_RGATE_FINE;
  localparam [8:0] RVREF = 9'h001 << `FMP_BYTE_RD_VREF;
  localparam [8:0] NONE = 9'h000;
  localparam [8:0] CA_BITS = (9'h001 << `FMP_CA_BITS) - 1'b1;
  localparam [8:0] CS_BITS = ALL & ~CA_BITS;

  localparam [1:0] POINT = `FMP_USRC_POINT;
  localparam [1:0] VREF = `FMP_USRC_VREF;
  localparam [1:0] CENTER = `FMP_USRC_CENTER;
  localparam [1:0] CHOSEN = `FMP_USRC_CHOSEN;

  localparam [1:0] M_NONE = `FMP_UMODE_NONE;
  localparam [1:0] M_COMPARE = `FMP_UMODE_COMPARE;
  localparam [1:0] M_MODE_REG = `FMP_UMODE_MODE_REG;
  localparam [1:0] M_BIT = `FMP_UMODE_BIT;
  localparam [1:0] M_LANE = `FMP_UMODE_LANE;
  localparam [1:0] M_RANK = `FMP_UMODE_RANK;
  localparam [1:0] M_SINGLE = `FMP_UMODE_SINGLE;
  localparam [1:0] M_SWEEP = `FMP_UMODE_SWEEP;
  // pick of the chip-select codes only, and a beat with the unmasked codes at their centers
  localparam [1:0] M_CS = 2'd3;
  localparam [1:0] O_CENTER = 2'd1;

  localparam [1:0] O_ZERO = `FMP_UOPND_ZERO;
  localparam [1:0] O_VREF = `FMP_UOPND_VREF;
  localparam [1:0] O_RESTORE = `FMP_UOPND_RESTORE;

  // restore, windowed, abortable
  localparam [2:0] F_NONE = 3'b000;
  localparam [2:0] F_SWEEP = 3'b011;
  localparam [2:0] F_RESTORE = 3'b110;
  localparam [2:0] F_LATE = 3'b100;
  localparam [2:0] F_WINDOW = 3'b010;

  // routine addresses
  localparam [AW-1:0] REFUSE = 7'd0;
  localparam [AW-1:0] P0 = 7'd2;
  localparam [AW-1:0] P0_LOOP = 7'd6;
  localparam [AW-1:0] P0_RESTORE = 7'd10;
  localparam [AW-1:0] P0_TAIL = 7'd11;
  localparam [AW-1:0] P1 = 7'd15;
  localparam [AW-1:0] P1_LOOP = 7'd19;
  localparam [AW-1:0] P1_RESTORE = 7'd23;
  localparam [AW-1:0] P1_TAIL = 7'd24;
  localparam [AW-1:0] P2 = 7'd28;
  localparam [AW-1:0] P2_VREF = 7'd32;
  localparam [AW-1:0] P2_LOOP = 7'd34;
  localparam [AW-1:0] P2_RESTORE = 7'd38;
  localparam [AW-1:0] P2_TAIL = 7'd40;
  localparam [AW-1:0] P3 = 7'd45;
  localparam [AW-1:0] P3_VREF = 7'd49;
  localparam [AW-1:0] P3_LOOP = 7'd51;
  localparam [AW-1:0] P3_RESTORE = 7'd55;
  localparam [AW-1:0] P3_TAIL = 7'd57;
  localparam [AW-1:0] P4 = 7'd61;
  localparam [AW-1:0] P4_LOOP = 7'd65;
  localparam [AW-1:0] P4_RESTORE = 7'd69;
  localparam [AW-1:0] P4_TAIL = 7'd70;
  localparam [AW-1:0] P5 = 7'd74;
  localparam [AW-1:0] P5_CA = 7'd79;
  localparam [AW-1:0] P5_CS = 7'd84;
  localparam [AW-1:0] P5_RESTORE = 7'd88;
  localparam [AW-1:0] P5_TAIL = 7'd90;

  function [`FMP_UC_W-1:0] uc;
    input [3:0] op;
    input [1:0] group;
    input [8:0] mask;
    input [1:0] src;
    input [3:0] slot;
    input [1:0] mode;
    input [1:0] opnd;
    input [2:0] flags;
    input [AW-1:0] target;
    begin
      uc = {target, flags[0], flags[1], flags[2], opnd, mode, slot, src, mask, group, op};
    end
  endfunction

  function [`FMP_UC_W-1:0] rom;
    input [AW-1:0] address;
    begin
      case (address)
        // refused: no code changed
        7'd0: rom = uc(ENDWIN, RD, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_NONE, REFUSE);
        7'd1: rom = uc(DONE, RD, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_NONE, REFUSE);

        // write leveling
        7'd2: rom = uc(SAVE, BY, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_NONE, REFUSE);
        7'd3: rom = uc(FIT, BY, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_NONE, REFUSE);
        7'd4: rom = uc(VSTART, BY, NONE, POINT, 4'd0, M_SINGLE, O_ZERO, F_SWEEP, REFUSE);
        7'd5: rom = uc(DSTART, BY, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_SWEEP, REFUSE);
        7'd6: rom = uc(BEAT, BY, WRLVL, POINT, 4'd0, M_NONE, O_ZERO, F_SWEEP, REFUSE);
        7'd7:
        rom = uc(PLAY, BY, NONE, POINT, `FMP_SLOT_TRAIN_WRLVL, M_COMPARE, O_ZERO, F_SWEEP, REFUSE);
        7'd8: rom = uc(FOLD, BY, NONE, POINT, 4'd0, M_LANE, O_ZERO, F_SWEEP, P0_LOOP);
        7'd9: rom = uc(PICK, BY, NONE, POINT, 4'd0, M_SINGLE, O_ZERO, F_SWEEP, REFUSE);
        7'd10: rom = uc(BEAT, BY, WRLVL, CENTER, 4'd0, M_NONE, O_ZERO, F_RESTORE, REFUSE);
        7'd11: rom = uc(ENDWIN, BY, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_WINDOW, REFUSE);
        7'd12: rom = uc(WRITE, BY, WRLVL, CENTER, 4'd0, M_NONE, O_ZERO, F_LATE, REFUSE);
        7'd13: rom = uc(STORE, BY, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_NONE, REFUSE);
        7'd14: rom = uc(DONE, BY, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_NONE, REFUSE);

        // read gate
        7'd15: rom = uc(SAVE, BY, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_NONE, REFUSE);
        7'd16: rom = uc(FIT, BY, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_NONE, REFUSE);
        7'd17: rom = uc(VSTART, BY, NONE, POINT, 4'd0, M_SINGLE, O_ZERO, F_SWEEP, REFUSE);
        7'd18: rom = uc(DSTART, BY, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_SWEEP, REFUSE);
        7'd19: rom = uc(BEAT, BY, RGATE, POINT, 4'd0, M_NONE, O_ZERO, F_SWEEP, REFUSE);
        7'd20:
        rom = uc(PLAY, BY, NONE, POINT, `FMP_SLOT_TRAIN_RGATE, M_COMPARE, O_ZERO, F_SWEEP, REFUSE);
        7'd21: rom = uc(FOLD, BY, NONE, POINT, 4'd0, M_LANE, O_ZERO, F_SWEEP, P1_LOOP);
        7'd22: rom = uc(PICK, BY, NONE, POINT, 4'd0, M_SINGLE, O_ZERO, F_SWEEP, REFUSE);
        7'd23: rom = uc(BEAT, BY, RGATE, CENTER, 4'd0, M_NONE, O_ZERO, F_RESTORE, REFUSE);
        7'd24: rom = uc(ENDWIN, BY, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_WINDOW, REFUSE);
        7'd25: rom = uc(WRITE, BY, RGATE, CENTER, 4'd0, M_NONE, O_ZERO, F_LATE, REFUSE);
        7'd26: rom = uc(STORE, BY, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_NONE, REFUSE);
        7'd27: rom = uc(DONE, BY, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_NONE, REFUSE);

        // read DQ 2D: read VREF outer, per-bit delay inner, VREF chosen per lane
        7'd28: rom = uc(SAVE, RD, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_NONE, REFUSE);
        7'd29: rom = uc(SAVE, BY, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_NONE, REFUSE);
        7'd30: rom = uc(FIT, RD, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_NONE, REFUSE);
        7'd31: rom = uc(VSTART, RD, NONE, POINT, 4'd0, M_SWEEP, O_ZERO, F_SWEEP, REFUSE);
        7'd32: rom = uc(BEAT, BY, RVREF, VREF, 4'd0, M_NONE, O_ZERO, F_SWEEP, REFUSE);
        7'd33: rom = uc(DSTART, RD, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_SWEEP, REFUSE);
        7'd34: rom = uc(BEAT, RD, ALL, POINT, 4'd0, M_NONE, O_ZERO, F_SWEEP, REFUSE);
        7'd35:
        rom = uc(PLAY, RD, NONE, POINT, `FMP_SLOT_TRAIN_READ, M_COMPARE, O_ZERO, F_SWEEP, REFUSE);
        7'd36: rom = uc(FOLD, RD, NONE, POINT, 4'd0, M_BIT, O_ZERO, F_SWEEP, P2_LOOP);
        7'd37: rom = uc(PICK, RD, NONE, POINT, 4'd0, M_LANE, O_ZERO, F_SWEEP, P2_VREF);
        7'd38: rom = uc(BEAT, RD, ALL, CENTER, 4'd0, M_NONE, O_ZERO, F_RESTORE, REFUSE);
        7'd39: rom = uc(BEAT, BY, RVREF, CHOSEN, 4'd0, M_NONE, O_ZERO, F_RESTORE, REFUSE);
        7'd40: rom = uc(ENDWIN, RD, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_WINDOW, REFUSE);
        7'd41: rom = uc(WRITE, RD, ALL, CENTER, 4'd0, M_NONE, O_ZERO, F_LATE, REFUSE);
        7'd42: rom = uc(WRITE, BY, RVREF, CHOSEN, 4'd0, M_NONE, O_ZERO, F_LATE, REFUSE);
        7'd43: rom = uc(STORE, RD, NONE, POINT, 4'd0, M_LANE, O_ZERO, F_NONE, REFUSE);
        7'd44: rom = uc(DONE, RD, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_NONE, REFUSE);

        // write DQ 2D: DRAM VREF outer through VREF_WRITE, VREF chosen per rank
        7'd45: rom = uc(SAVE, WR, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_NONE, REFUSE);
        7'd46: rom = uc(FIT, WR, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_NONE, REFUSE);
        7'd47:
        rom = uc(PLAY, WR, NONE, POINT, `FMP_SLOT_VREF_READ, M_MODE_REG, O_ZERO, F_WINDOW, REFUSE);
        7'd48: rom = uc(VSTART, WR, NONE, POINT, 4'd0, M_SWEEP, O_ZERO, F_SWEEP, REFUSE);
        7'd49:
        rom = uc(PLAY, WR, NONE, POINT, `FMP_SLOT_VREF_WRITE, M_NONE, O_VREF, F_SWEEP, REFUSE);
        7'd50: rom = uc(DSTART, WR, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_SWEEP, REFUSE);
        7'd51: rom = uc(BEAT, WR, ALL, POINT, 4'd0, M_NONE, O_ZERO, F_SWEEP, REFUSE);
        7'd52:
        rom = uc(PLAY, WR, NONE, POINT, `FMP_SLOT_TRAIN_WRITE, M_COMPARE, O_ZERO, F_SWEEP, REFUSE);
        7'd53: rom = uc(FOLD, WR, NONE, POINT, 4'd0, M_BIT, O_ZERO, F_SWEEP, P3_LOOP);
        7'd54: rom = uc(PICK, WR, NONE, POINT, 4'd0, M_RANK, O_ZERO, F_SWEEP, P3_VREF);
        7'd55: rom = uc(BEAT, WR, ALL, CENTER, 4'd0, M_NONE, O_ZERO, F_RESTORE, REFUSE);
        // the window is looked at only up to the first restore request, where the last restore
        // beat leaves; a window lost later fails the VREF_WRITE and keeps the restored codes
        7'd56:
        rom = uc(PLAY, WR, NONE, POINT, `FMP_SLOT_VREF_WRITE, M_NONE, O_RESTORE, F_RESTORE, REFUSE);
        7'd57: rom = uc(ENDWIN, WR, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_NONE, REFUSE);
        7'd58: rom = uc(WRITE, WR, ALL, CENTER, 4'd0, M_NONE, O_ZERO, F_LATE, REFUSE);
        7'd59: rom = uc(STORE, WR, NONE, POINT, 4'd0, M_RANK, O_ZERO, F_NONE, REFUSE);
        7'd60: rom = uc(DONE, WR, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_NONE, REFUSE);

        // per-bit deskew at the read VREF in use
        7'd61: rom = uc(SAVE, RD, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_NONE, REFUSE);
        7'd62: rom = uc(FIT, RD, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_NONE, REFUSE);
        7'd63: rom = uc(VSTART, RD, NONE, POINT, 4'd0, M_SINGLE, O_ZERO, F_SWEEP, REFUSE);
        7'd64: rom = uc(DSTART, RD, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_SWEEP, REFUSE);
        7'd65: rom = uc(BEAT, RD, ALL, POINT, 4'd0, M_NONE, O_ZERO, F_SWEEP, REFUSE);
        7'd66:
        rom = uc(PLAY, RD, NONE, POINT, `FMP_SLOT_TRAIN_READ, M_COMPARE, O_ZERO, F_SWEEP, REFUSE);
        7'd67: rom = uc(FOLD, RD, NONE, POINT, 4'd0, M_BIT, O_ZERO, F_SWEEP, P4_LOOP);
        7'd68: rom = uc(PICK, RD, NONE, POINT, 4'd0, M_SINGLE, O_ZERO, F_SWEEP, REFUSE);
        7'd69: rom = uc(BEAT, RD, ALL, CENTER, 4'd0, M_NONE, O_ZERO, F_RESTORE, REFUSE);
        7'd70: rom = uc(ENDWIN, RD, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_WINDOW, REFUSE);
        7'd71: rom = uc(WRITE, RD, ALL, CENTER, 4'd0, M_NONE, O_ZERO, F_LATE, REFUSE);
        7'd72: rom = uc(STORE, RD, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_NONE, REFUSE);
        7'd73: rom = uc(DONE, RD, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_NONE, REFUSE);

        // CA training, CA bits first, then both CS codes with the CA bits at their centers
        7'd74: rom = uc(SAVE, CA, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_NONE, REFUSE);
        7'd75: rom = uc(FIT, CA, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_NONE, REFUSE);
        7'd76: rom = uc(PLAY, CA, NONE, POINT, `FMP_SLOT_CA_ENTER, M_NONE, O_ZERO, F_SWEEP, REFUSE);
        7'd77: rom = uc(VSTART, CA, NONE, POINT, 4'd0, M_SINGLE, O_ZERO, F_SWEEP, REFUSE);
        7'd78: rom = uc(DSTART, CA, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_SWEEP, REFUSE);
        7'd79: rom = uc(BEAT, CA, CA_BITS, POINT, 4'd0, M_NONE, O_ZERO, F_SWEEP, REFUSE);
        7'd80:
        rom = uc(PLAY, CA, NONE, POINT, `FMP_SLOT_CA_PATTERN, M_COMPARE, O_ZERO, F_SWEEP, REFUSE);
        7'd81: rom = uc(FOLD, CA, NONE, POINT, 4'd0, M_BIT, O_ZERO, F_SWEEP, P5_CA);
        7'd82: rom = uc(PICK, CA, NONE, POINT, 4'd0, M_SINGLE, O_ZERO, F_SWEEP, REFUSE);
        7'd83: rom = uc(DSTART, CA, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_SWEEP, REFUSE);
        7'd84: rom = uc(BEAT, CA, CS_BITS, POINT, 4'd0, M_NONE, O_CENTER, F_SWEEP, REFUSE);
        7'd85:
        rom = uc(PLAY, CA, NONE, POINT, `FMP_SLOT_CA_PATTERN, M_COMPARE, O_ZERO, F_SWEEP, REFUSE);
        7'd86: rom = uc(FOLD, CA, NONE, POINT, 4'd0, M_BIT, O_ZERO, F_SWEEP, P5_CS);
        7'd87: rom = uc(PICK, CA, NONE, POINT, 4'd0, M_CS, O_ZERO, F_SWEEP, REFUSE);
        7'd88: rom = uc(BEAT, CA, ALL, CENTER, 4'd0, M_NONE, O_ZERO, F_RESTORE, REFUSE);
        // the exits follow the restore beat, because the DRAM takes them through the restored
        // codes. A failed exit leaves its rank in training and moves on to the next rank.
        7'd89:
        rom = uc(PLAY, CA, NONE, POINT, `FMP_SLOT_CA_EXIT, M_NONE, O_ZERO, F_RESTORE, REFUSE);
        7'd90: rom = uc(ENDWIN, CA, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_NONE, REFUSE);
        7'd91: rom = uc(WRITE, CA, ALL, CENTER, 4'd0, M_NONE, O_ZERO, F_LATE, REFUSE);
        7'd92: rom = uc(STORE, CA, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_NONE, REFUSE);
        7'd93: rom = uc(DONE, CA, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_NONE, REFUSE);

        default: rom = uc(DONE, RD, NONE, POINT, 4'd0, M_NONE, O_ZERO, F_NONE, REFUSE);
      endcase
    end
  endfunction

  assign instr = rom(addr);
  assign instr_ahead = rom(addr_ahead);

  // per-program entry points and the shape of its sweep, for the cost
  always @(*) begin
    prog_valid = 1'b1;
    prog_two_d = 1'b0;
    prog_vref_beat = 1'b0;
    prog_vref_dram = 1'b0;
    prog_restore_two = 1'b0;
    prog_ca = 1'b0;
    case (prog_select)
      `FMP_TRAIN_WRLVL: begin
        prog_entry = P0;
        prog_restore = P0_RESTORE;
        prog_tail = P0_TAIL;
        prog_slot = `FMP_SLOT_TRAIN_WRLVL;
      end
      `FMP_TRAIN_RGATE: begin
        prog_entry = P1;
        prog_restore = P1_RESTORE;
        prog_tail = P1_TAIL;
        prog_slot = `FMP_SLOT_TRAIN_RGATE;
      end
      `FMP_TRAIN_READ_2D: begin
        prog_entry = P2;
        prog_restore = P2_RESTORE;
        prog_tail = P2_TAIL;
        prog_slot = `FMP_SLOT_TRAIN_READ;
        prog_two_d = 1'b1;
        prog_vref_beat = 1'b1;
        prog_restore_two = 1'b1;
      end
      `FMP_TRAIN_WRITE_2D: begin
        prog_entry = P3;
        prog_restore = P3_RESTORE;
        prog_tail = P3_TAIL;
        prog_slot = `FMP_SLOT_TRAIN_WRITE;
        prog_two_d = 1'b1;
        prog_vref_dram = 1'b1;
      end
      `FMP_TRAIN_DESKEW: begin
        prog_entry = P4;
        prog_restore = P4_RESTORE;
        prog_tail = P4_TAIL;
        prog_slot = `FMP_SLOT_TRAIN_READ;
      end
      `FMP_TRAIN_CA: begin
        prog_entry = P5;
        prog_restore = P5_RESTORE;
        prog_tail = P5_TAIL;
        prog_slot = `FMP_SLOT_CA_PATTERN;
        prog_ca = 1'b1;
      end
      default: begin
        prog_valid = 1'b0;
        prog_entry = REFUSE;
        prog_restore = REFUSE;
        prog_tail = REFUSE;
        prog_slot = 4'd0;
      end
    endcase
  end

  assign refuse_entry = REFUSE;

endmodule
