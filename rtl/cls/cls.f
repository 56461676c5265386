+incdir+../include
../common/als_ram_sp.v
als_cls_arbiter.v
als_cls_time.v
als_cls_hash.v
als_cls_police_entry.v
als_cls_police.v
als_cls_flow.v
als_cls_response.v
als_cls.v
