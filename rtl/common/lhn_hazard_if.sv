// Line serialization requests between the tracker and the hazard unit.
interface lhn_hazard_if;
  import lhn_pkg::*;

  // INSERT AT P1
  logic              ins_valid;
  logic [ TRK_W-1:0] ins_trk;
  logic [LINE_W-1:0] ins_line;
  logic              ins_behind_active;  // back-invalidation, goes right behind the active one

  // INSERT RESULT AT P2
  logic              ins_rsp_valid;
  logic [ TRK_W-1:0] ins_rsp_trk;
  logic              ins_rsp_active;  // the inserted tracker owns the line now
  logic [ TRK_W-1:0] ins_rsp_pred;  // tracker it waits behind

  // RELEASE OF THE ACTIVE TRACKER
  logic              rel_valid;
  logic [ TRK_W-1:0] rel_trk;

  // UNLINK OF A WAITING BACK-INVALIDATION
  logic              unl_valid;
  logic [ TRK_W-1:0] unl_trk;

  // SUCCESSOR BECAME ACTIVE
  logic              wake_valid;
  logic [ TRK_W-1:0] wake_trk;

  modport hazard(
      input ins_valid,
      input ins_trk,
      input ins_line,
      input ins_behind_active,
      output ins_rsp_valid,
      output ins_rsp_trk,
      output ins_rsp_active,
      output ins_rsp_pred,
      input rel_valid,
      input rel_trk,
      input unl_valid,
      input unl_trk,
      output wake_valid,
      output wake_trk
  );

  modport tracker(
      output ins_valid,
      output ins_trk,
      output ins_line,
      output ins_behind_active,
      input ins_rsp_valid,
      input ins_rsp_trk,
      input ins_rsp_active,
      input ins_rsp_pred,
      output rel_valid,
      output rel_trk,
      output unl_valid,
      output unl_trk,
      input wake_valid,
      input wake_trk
  );
endinterface
