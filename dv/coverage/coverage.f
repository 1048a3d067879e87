--coverage-line
--coverage-user
+define+ERX_COVER
