// bnf_desc: one command descriptor (Interfaces, "Descriptor"), the ring it goes to and,
// for a program, the host data it carries.
//
// pack() gives the 16 little-endian words written into the ring (apply: word 8 [16], the
// read-level sweep's apply bit). data and meta hold a program's sectors (2,048 bytes each)
// and metadata (28 bytes each, the host record's bytes 28 .. 31 are not used on programs).
// rsvd lets a test set reserved bits (an invalid descriptor).
class bnf_desc;

  int                     ring;
  logic            [ 7:0] opc;
  bit                     nopair;
  bit                     nocache;
  logic            [15:0] cid;
  logic            [19:0] row;
  int                     die;
  int                     cw_start;
  int                     cw_count;
  int                     code;
  logic            [ 7:0] faddr;
  logic            [31:0] fdata;
  longint unsigned        daddr;
  longint unsigned        maddr;
  logic            [ 1:0] xmode;
  int                     xctx;
  int                     xcnt;
  longint unsigned        xlist;
  bit                     apply;
  logic            [31:0] rsvd         [16];  // ORed into the packed words
  byte unsigned           data         [];
  byte unsigned           meta         [];
  // Filled in by the firmware when the descriptor is written
  int                     slot;
  longint unsigned        submit_cycle;

  function new();
    ring = RING_MAINT;
    opc  = DOP_READ_STATUS;
    foreach (rsvd[i]) rsvd[i] = 32'd0;
    xmode = XMODE_NONE;
    xctx  = 0;
    xcnt  = 0;
    xlist = 64'h0;
    apply = 1'b0;
    slot  = -1;
  endfunction

  function void pack(output logic [31:0] w[16]);
    foreach (w[i]) w[i] = 32'd0;
    w[0]  = {cid, 6'd0, nocache, nopair, opc};
    w[1]  = {die[7:0], 4'd0, row};
    w[2]  = {8'd0, faddr, 6'd0, code[1:0], cw_count[3:0], 1'b0, cw_start[2:0]};
    w[3]  = fdata;
    w[4]  = daddr[31:0];
    w[5]  = daddr[63:32];
    w[6]  = maddr[31:0];
    w[7]  = maddr[63:32];
    w[8]  = {15'd0, apply, 3'd0, xcnt[4:0], xctx[3:0], 2'd0, xmode};
    w[10] = xlist[31:0];
    w[11] = xlist[63:32];
    foreach (w[i]) w[i] |= rsvd[i];
  endfunction

  function string opc_name();
    case (opc)
      DOP_READ: return "read";
      DOP_PROGRAM: return "program";
      DOP_ERASE: return "erase";
      DOP_RESET: return "reset";
      DOP_READ_ID: return "read_id";
      DOP_READ_STATUS: return "read_status";
      DOP_GET_FEAT: return "get_features";
      DOP_SET_FEAT: return "set_features";
      DOP_SWEEP: return "sweep";
      default: return $sformatf("opcode_%02h", opc);
    endcase
  endfunction

  function string xor_name();
    case (xmode)
      XMODE_MEMBER: return $sformatf(" member ctx %0d", xctx);
      XMODE_PARITY: return $sformatf(" parity ctx %0d of %0d", xctx, xcnt);
      XMODE_REBUILD: return $sformatf(" rebuild of %0d members", xcnt);
      default: return "";
    endcase
  endfunction

  function string sprint();
    return {
      $sformatf(
          "cid %04h %s ring %0d slot %0d die %0d row %05h cw %0d+%0d code %0d faddr %02h",
          cid,
          opc_name(),
          ring,
          slot,
          die,
          row,
          cw_start,
          cw_count,
          code,
          faddr
      ),
      xor_name()
    };
  endfunction

endclass
