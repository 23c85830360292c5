-F tech.f
-F model/model.f
